// =============================================================================
// osd_ctx.sv : lock state machines and slot scheduler
// =============================================================================

module osd_ctx
  import osd_pkg::*;
#(
  parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
  input  logic                         clk,
  input  logic                         rst_n,

  // Registers
  input  osd_glb_cfg_t                 glb_cfg,
  input  osd_ctx_cfg_t [CFG.nsc-1:0]   ctx_cfg,
  input  logic [CFG.nsc-1:0]           reset_req,
  output logic                         table_take,

  // Lanes and shared units
  input  osd_lane_evt_t [CFG.nsc-1:0]  evt,
  input  osd_upd_rpt_t [CFG.nsc-1:0]   rpt,
  input  osd_foe_rsp_t                 foe_rsp,
  input  osd_sync_t [CFG.nsc-1:0]      sync,
  input  logic [CFG.nsc-1:0]           hdr_sf_miss,
  input  logic [CFG.nsc-1:0]           sing_done,
  input  logic [CFG.nsc-1:0]           sing_flag,

  // Control
  output osd_ctx_ctl_t [CFG.nsc-1:0]   ctl,
  output osd_sched_t                   sched,
  output osd_cmd_t [CFG.nsc-1:0]       cmd,
  output logic [CFG.nsc-1:0]           foe_req,
  output logic [CFG.nsc-1:0]           sing_check,
  output osd_ctx_cnt_t [CFG.nsc-1:0]   cnt,
  output logic [CFG.nsc-1:0][NCO_W-1:0] foe_word
);

endmodule
