// =============================================================================
// osd_rst_sync.sv : reset synchronizer wrapper
// =============================================================================

module osd_rst_sync #(
    parameter int unsigned STAGES = 2,
    parameter int unsigned COPIES = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [COPIES-1:0] rst_sync_n
);

  logic [STAGES-2:0] sync_q;

  // The released reset is read by assertions in their disable condition,
  // which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  logic [COPIES-1:0] last_q;
  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  // Assert asynchronously, release on the STAGES-th rising edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q[0] <= 1'b1;
      for (int s = 1; s < STAGES - 1; s++) begin
        sync_q[s] <= sync_q[s-1];
      end
    end
  end

  // Every copy of the last stage samples the same earlier stage, so all
  // copies release on one edge and each can drive a reset net of its own.
  // The copies carry keep because synthesis merges identical flops.
  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_q[k] <= 1'b0;
      end else begin
        last_q[k] <= sync_q[STAGES-2];
      end
    end
  end

  assign rst_sync_n = last_q;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (STAGES < 2) begin : g_stages_check
    $error("osd_rst_sync needs at least two stages");
  end

  // Sampled on the falling edge. A simulation that starts with rst_n low has
  // no edge of rst_n, so the flops hold random values up to the first rising
  // edge of clk.
  a_low_in_reset :
  assert property (@(negedge clk) !rst_n |-> rst_sync_n == '0);

  a_copies_agree :
  assert property (@(negedge clk) rst_sync_n == {COPIES{rst_sync_n[0]}});

  a_release_in_order :
  assert property (@(negedge clk) $rose(rst_sync_n[0]) |-> $past(sync_q[STAGES-2]));
`endif

endmodule
