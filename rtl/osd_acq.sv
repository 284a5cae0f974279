// =============================================================================
// osd_acq.sv : shared frequency estimator, header search, singularity check
// =============================================================================

module osd_acq
  import osd_pkg::*;
#(
  parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
  parameter type      eq_beat_t  = logic,
  parameter type      cpr_beat_t = logic
) (
  input  logic                        clk,
  input  logic                        rst_n,

  input  osd_glb_cfg_t                glb_cfg,
  input  osd_ctx_cfg_t [CFG.nsc-1:0]  ctx_cfg,
  input  osd_ctx_ctl_t [CFG.nsc-1:0]  ctl,

  // Frequency estimator
  input  logic [CFG.nsc-1:0]          foe_req,
  input  eq_beat_t [CFG.nsc-1:0]      eq_beat,
  output osd_foe_rsp_t                foe_rsp,

  // Header search
  input  cpr_beat_t [CFG.nsc-1:0]     cpr_beat,
  output osd_sync_t [CFG.nsc-1:0]     sync,
  output logic [CFG.nsc-1:0]          hdr_sf_miss,

  // Singularity check
  input  osd_upd_rpt_t [CFG.nsc-1:0]  rpt,
  input  logic [CFG.nsc-1:0]          sing_check,
  output logic [CFG.nsc-1:0]          sing_done,
  output logic [CFG.nsc-1:0]          sing_flag
);

endmodule
