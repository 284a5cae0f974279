// =============================================================================
// osd_tr_interp_pnr.sv : osd_tr_interp with the lane types for layout
// =============================================================================

// The window beat is local to osd_tr, so its fields are repeated here and
// must follow that module.
module osd_tr_interp_pnr (
    clk,
    rst_n,
    active,
    cfg_epoch,
    track,
    framed,
    win_beat,
    tr_beat,
    sf_boundary,
    restart
);
  import osd_pkg::*;

  parameter osd_cfg_t CFG = OSD_CFG_DEFAULT;

  `include "osd_types.svh"

  localparam int unsigned NW = 2 * CFG.p + 4;
  localparam int unsigned MU_W = 21;
  localparam int unsigned DELTA_W = 17;

  typedef struct packed {
    logic                      valid;
    logic                      restart;
    logic [BEAT_IDX_W-1:0]     beat_idx;
    logic                      framed;
    logic [NCO_EPOCH_W-1:0]    epoch;
    logic [MU_W-1:0]           mu;
    logic signed [DELTA_W-1:0] delta;
    logic signed [DELTA_W+1:0] delta3;
    osd_smp_t [NW-1:0]         x;
    osd_smp_t [NW-1:0]         y;
  } win_beat_t;

  input logic clk;
  input logic rst_n;

  input logic active;
  input logic cfg_epoch;
  input logic track;
  input logic framed;

  input win_beat_t win_beat;
  output osd_tr_beat_t tr_beat;
  output logic sf_boundary;
  output logic restart;

  osd_tr_interp #(
      .CFG       (CFG),
      .win_beat_t(win_beat_t),
      .tr_beat_t (osd_tr_beat_t)
  ) u_interp (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (active),
      .cfg_epoch  (cfg_epoch),
      .track      (track),
      .framed     (framed),
      .win_beat   (win_beat),
      .tr_beat    (tr_beat),
      .sf_boundary(sf_boundary),
      .restart    (restart)
  );

endmodule
