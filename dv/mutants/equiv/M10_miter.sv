// =============================================================================
// M10_miter.sv : osd_cpr_window against its M10 mutant
// =============================================================================

// Both copies start in reset and see the same inputs. The property compares
// out_valid, the one output whose cone holds hist_new, which M10.sby checks
// on the netlist before the proof.
module equiv_osd_cpr_window_miter
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             clear,
    input logic                             in_valid,
    input osd_tag_t                         in_tag,
    input logic                             in_mod16,
    input logic     [      5:0]             in_window,
    input osd_sym_t [CFG.p-1:0][2-1:0]      in_sym,
    input osd_sym_t [CFG.p-1:0][2-1:0]      in_u,
    input logic     [CFG.p-1:0][  1:0][7:0] in_v_re,
    input logic     [CFG.p-1:0][  1:0][7:0] in_v_im
);

  logic gold_valid;
  logic gate_valid;

  osd_cpr_window #(
      .CFG(CFG)
  ) u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .in_valid  (in_valid),
      .in_tag    (in_tag),
      .in_mod16  (in_mod16),
      .in_window (in_window),
      .in_sym    (in_sym),
      .in_u      (in_u),
      .in_v_re   (in_v_re),
      .in_v_im   (in_v_im),
      .out_valid (gold_valid),
      .out_tag   (),
      .out_mod16 (),
      .out_u     (),
      .out_pick_u(),
      .out_pick_s(),
      .out_bps   (),
      .out_vv_re (),
      .out_vv_im (),
      .out_vv_nre(),
      .out_vv_nim()
  );

  osd_cpr_window_mutant #(
      .CFG(CFG)
  ) u_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .in_valid  (in_valid),
      .in_tag    (in_tag),
      .in_mod16  (in_mod16),
      .in_window (in_window),
      .in_sym    (in_sym),
      .in_u      (in_u),
      .in_v_re   (in_v_re),
      .in_v_im   (in_v_im),
      .out_valid (gate_valid),
      .out_tag   (),
      .out_mod16 (),
      .out_u     (),
      .out_pick_u(),
      .out_pick_s(),
      .out_bps   (),
      .out_vv_re (),
      .out_vv_im (),
      .out_vv_nre(),
      .out_vv_nim()
  );

  // Power-up reset in the first step
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  a_valid_equal :
  assert property (@(posedge clk) gold_valid == gate_valid);

endmodule
