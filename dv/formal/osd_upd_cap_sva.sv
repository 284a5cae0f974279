// =============================================================================
// osd_upd_cap_sva.sv : capture buffer pairing checks, bound into osd_upd_cap
// =============================================================================

module osd_upd_cap_sva
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned SC = CFG.slot_cycles;
  localparam int unsigned NBANK = CFG.lead + 1;
  localparam int unsigned IDX_W = (SC > 1) ? $clog2(SC) : 1;
  localparam int unsigned BUF_N = 1 << IDX_W;

  // ---------------------------------------------------------------------------
  // Captured context of every entry
  // ---------------------------------------------------------------------------
  // Upward references into the osd_upd_cap instance this module is bound to
  logic [NBANK-1:0][BUF_N-1:0][CTX_W-1:0] src_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NBANK; b++) begin
      for (int i = 0; i < BUF_N; i++) begin
        if (osd_upd_cap.cap_we && 32'(osd_upd_cap.cap_bank) == b &&
            32'(osd_upd_cap.cap_count) == i) begin
          src_q[b][i] <= osd_upd_cap.cap_ctx;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pairing
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    // never across contexts
    a_pair_ctx :
    assert property (@(posedge clk) disable iff (!rst_n)
      osd_upd_cap.pair_we[b] |->
      src_q[b][osd_upd_cap.pair_idx[b]] == osd_upd_cap.bank_ctx_q[b]);

    // a window takes one reference
    a_pair_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      osd_upd_cap.pair_we[b] |-> !osd_upd_cap.buf_q[b][osd_upd_cap.pair_idx[b]].paired);

    // a reference goes to one window
    for (genvar o = b + 1; o < NBANK; o++) begin : g_other
      a_pair_one_window :
      assert property (@(posedge clk) disable iff (!rst_n)
        osd_upd_cap.pair_we[b] && osd_upd_cap.pair_we[o] |->
        osd_upd_cap.bank_ctx_q[b] != osd_upd_cap.bank_ctx_q[o]);
    end
  end

endmodule

bind osd_upd_cap osd_upd_cap_sva #(
    .CFG(CFG)
) u_osd_upd_cap_sva (
    .clk  (clk),
    .rst_n(rst_n)
);
