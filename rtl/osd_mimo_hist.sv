// =============================================================================
// osd_mimo_hist.sv : sample history and extended beat of osd_mimo
// =============================================================================

module osd_mimo_hist
  import osd_pkg::*;
#(
    parameter  osd_cfg_t    CFG   = OSD_CFG_DEFAULT,
    parameter  int unsigned DEPTH = 10,
    localparam int unsigned NSMP  = 2 * CFG.p,
    localparam int unsigned EXT   = DEPTH + NSMP
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Beat samples of both polarizations, oldest at index 0
    input logic                     advance,
    input osd_smp_t [1:0][NSMP-1:0] smp,

    // The last DEPTH samples of earlier beats, then the beat
    output osd_smp_t [1:0][EXT-1:0] ext
);

  osd_smp_t [1:0][DEPTH-1:0] hist;

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      for (int n = 0; n < DEPTH; n++) begin
        ext[q][n] = hist[q][n];
      end
      for (int i = 0; i < NSMP; i++) begin
        ext[q][DEPTH+i] = smp[q][i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist <= '0;
    end else if (clear) begin
      hist <= '0;
    end else if (advance) begin
      for (int q = 0; q < 2; q++) begin
        for (int n = 0; n < DEPTH; n++) begin
          hist[q][n] <= ext[q][NSMP+n];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  initial begin
    assert (DEPTH >= 1)
    else $fatal(1, "osd_mimo_hist: empty history");
  end

  // The history holds the newest samples of the last accepted beat
  a_history_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
    advance && !clear |=> hist[0][DEPTH-1] == $past(
      ext[0][EXT-1]
  ) && hist[1][DEPTH-1] == $past(
      ext[1][EXT-1]
  ));

  a_history_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !advance && !clear |=> $stable(hist));
`endif

endmodule
