// =============================================================================
// osd_upd.sv : shared tap-update engine
// =============================================================================

module osd_upd
  import osd_pkg::*;
#(
  parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
  parameter type      win_t      = logic,
  parameter type      dd_ref_t   = logic,
  parameter type      bank_req_t = logic,
  parameter type      bank_rsp_t = logic
) (
  input  logic                        clk,
  input  logic                        rst_n,

  input  osd_ctx_cfg_t [CFG.nsc-1:0]  ctx_cfg,
  input  osd_ctx_ctl_t [CFG.nsc-1:0]  ctl,
  input  osd_sched_t                  sched,
  input  osd_cmd_t [CFG.nsc-1:0]      cmd,

  // Lanes
  input  win_t [CFG.nsc-1:0]          win,
  input  dd_ref_t [CFG.nsc-1:0]       dd_ref,
  output bank_req_t [CFG.nsc-1:0]     bank_req,
  input  bank_rsp_t [CFG.nsc-1:0]     bank_rsp,
  output osd_tr_ctl_t [CFG.nsc-1:0]   tr_ctl,

  // Reports
  output osd_upd_rpt_t [CFG.nsc-1:0]  rpt
);

endmodule
