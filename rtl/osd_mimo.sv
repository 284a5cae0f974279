// =============================================================================
// osd_mimo.sv : T/2-spaced 2x2 butterfly with two tap banks
// =============================================================================

module osd_mimo
  import osd_pkg::*;
#(
  parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
  parameter type      tr_beat_t  = logic,
  parameter type      eq_beat_t  = logic,
  parameter type      win_t      = logic,
  parameter type      bank_req_t = logic,
  parameter type      bank_rsp_t = logic
) (
  input  logic         clk,
  input  logic         rst_n,

  input  osd_ctx_ctl_t ctl,

  // Beats
  input  tr_beat_t     tr_beat,
  output eq_beat_t     eq_beat,

  // Engine
  output win_t         win,
  input  bank_req_t    bank_req,
  output bank_rsp_t    bank_rsp
);

endmodule
