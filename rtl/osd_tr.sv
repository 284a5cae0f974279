// =============================================================================
// osd_tr.sv : NCO, elastic buffer and timing recovery
// =============================================================================

module osd_tr
  import osd_pkg::*;
#(
  parameter osd_cfg_t CFG       = OSD_CFG_DEFAULT,
  parameter type      in_beat_t = logic,
  parameter type      tr_beat_t = logic
) (
  input  logic                    clk,
  input  logic                    rst_n,

  // Context control
  input  osd_ctx_cfg_t            ctx_cfg,
  input  logic                    cfg_epoch,
  input  osd_glb_cfg_t            glb_cfg,
  input  osd_ctx_ctl_t            ctl,

  // Engine, frequency tracking and frame sync
  input  osd_tr_ctl_t             tr_ctl,
  input  logic signed [NCO_W-1:0] ft_word,
  input  osd_sync_t               sync,

  // Beats
  input  in_beat_t                in_beat,
  output tr_beat_t                tr_beat,

  // Events and status
  output logic                    sf_boundary,
  output logic                    buf_error,
  output logic                    wd_expired,
  output logic                    framed,
  output logic [NCO_W-1:0]        nco_word
);

endmodule
