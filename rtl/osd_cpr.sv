// =============================================================================
// osd_cpr.sv : polarization tracker and carrier phase recovery
// =============================================================================

module osd_cpr
  import osd_pkg::*;
#(
  parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
  parameter type      eq_beat_t  = logic,
  parameter type      cpr_beat_t = logic,
  parameter type      dd_ref_t   = logic
) (
  input  logic                    clk,
  input  logic                    rst_n,

  input  osd_ctx_cfg_t            ctx_cfg,
  input  osd_ctx_ctl_t            ctl,
  input  osd_sync_t               sync,

  // Beats
  input  eq_beat_t                eq_beat,
  output cpr_beat_t               cpr_beat,

  // Engine reference and frequency tracking
  output dd_ref_t                 dd_ref,
  output logic signed [NCO_W-1:0] ft_word
);

endmodule
