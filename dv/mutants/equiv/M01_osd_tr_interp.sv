// =============================================================================
// M01_osd_tr_interp.sv : osd_tr_interp ports with the epoch tag qualified
// =============================================================================

// A tag is defined only with a valid beat, so the valid and the cfg_epoch
// field leave this wrapper as two one-hot codes of the pair. Neither code
// bit is the valid register itself, because eqy would otherwise cut the
// epoch proof at that register. Every other field is compared unchanged.
module equiv_osd_tr_interp
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = '{nsc: 1, p: 2, ntaps: 7, slot_cycles: 16, lead: 4},
    localparam int unsigned WIN_BITS = 3 + BEAT_IDX_W + NCO_EPOCH_W + 57
        + 2 * (2 * CFG.p + 4) * $bits(
        osd_smp_t
    ),
    localparam int unsigned TR_BITS = 1 + $bits(osd_tag_t) + 4 * CFG.p * $bits(osd_smp_t)
) (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic cfg_epoch,
    input logic track,
    input logic framed,
    input logic [WIN_BITS-1:0] win_beat,
    output logic [1:0] valid_code,
    output logic [TR_BITS-1:0] tr_rest,
    output logic sf_boundary,
    output logic restart
);

  `include "osd_types.svh"

  localparam int unsigned NS = 2 * CFG.p;
  localparam int unsigned NW = NS + 4;
  localparam int unsigned MU_W = 21;
  localparam int unsigned DELTA_W = 17;

  // Same layout as the window beat of osd_tr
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

  if ($bits(win_beat_t) != WIN_BITS || $bits(osd_tr_beat_t) != TR_BITS) begin : g_width
    $error("port widths differ from the beat types");
  end

  osd_tr_beat_t beat;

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
      .win_beat   (win_beat_t'(win_beat)),
      .tr_beat    (beat),
      .sf_boundary(sf_boundary),
      .restart    (restart)
  );

  // Valid and cfg_epoch are zero here, they travel in valid_code
  always_comb begin
    osd_tr_beat_t rest;
    rest               = beat;
    rest.valid         = 1'b0;
    rest.tag.cfg_epoch = 1'b0;
    tr_rest            = rest;
  end

  assign valid_code[1] = beat.valid && !beat.tag.cfg_epoch;
  assign valid_code[0] = beat.valid && beat.tag.cfg_epoch;

endmodule
