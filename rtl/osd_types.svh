// =============================================================================
// osd_types.svh : lane interface structs sized from CFG
// =============================================================================
// Included inside a module body that has an osd_pkg::osd_cfg_t parameter CFG.

// -----------------------------------------------------------------------------
// Channelizer beat, 2P samples per polarization, oldest at index 0
// -----------------------------------------------------------------------------
typedef struct packed {
  logic                                   valid;
  osd_pkg::osd_in_smp_t [2*CFG.p-1:0]     x;
  osd_pkg::osd_in_smp_t [2*CFG.p-1:0]     y;
} osd_in_beat_t;

// -----------------------------------------------------------------------------
// osd_tr to osd_mimo, even samples on symbol centres
// -----------------------------------------------------------------------------
typedef struct packed {
  logic                                   valid;
  osd_pkg::osd_tag_t                      tag;
  osd_pkg::osd_smp_t [2*CFG.p-1:0]        x;
  osd_pkg::osd_smp_t [2*CFG.p-1:0]        y;
} osd_tr_beat_t;

// -----------------------------------------------------------------------------
// osd_mimo to osd_cpr and osd_acq, one symbol per polarization and lane
// -----------------------------------------------------------------------------
typedef struct packed {
  logic                                   valid;
  osd_pkg::osd_tag_t                      tag;
  osd_pkg::osd_sym_t [CFG.p-1:0]          x;
  osd_pkg::osd_sym_t [CFG.p-1:0]          y;
} osd_eq_beat_t;

// -----------------------------------------------------------------------------
// osd_cpr to osd_demap and osd_acq
// -----------------------------------------------------------------------------
typedef struct packed {
  logic                                   valid;
  osd_pkg::osd_tag_t                      tag;
  osd_pkg::osd_sym_t [CFG.p-1:0]          x;       // after swap and offsets
  osd_pkg::osd_sym_t [CFG.p-1:0]          y;
  logic [CFG.p-1:0][1:0]                  quad_x;  // hard quadrant, MIMO output X
  logic [CFG.p-1:0][1:0]                  quad_y;  // hard quadrant, MIMO output Y
  logic                                   slip;    // pilot slip corrected in this beat
  logic                                   slip_repaired;  // with slip, symbols turned back
} osd_cpr_beat_t;

// -----------------------------------------------------------------------------
// Engine symbol windows from osd_mimo, [pick][pol][tap], tap k at sample 2j-k
// -----------------------------------------------------------------------------
typedef struct packed {
  logic                                                valid;
  osd_pkg::osd_tag_t                                   tag;
  osd_pkg::osd_smp_t [1:0][1:0][CFG.ntaps-1:0]         win;
} osd_win_t;

// -----------------------------------------------------------------------------
// Engine references from osd_cpr, [pick][pol], decision times exp(j phase)
// -----------------------------------------------------------------------------
typedef struct packed {
  logic                                   valid;
  osd_pkg::osd_tag_t                      tag;
  osd_pkg::osd_sym_t [1:0][1:0]           ref_rot;
} osd_dd_ref_t;

// -----------------------------------------------------------------------------
// Bank load and swap, [filter xx, xy, yx, yy][tap]
// -----------------------------------------------------------------------------
typedef struct packed {
  logic                                        load;
  logic                                        swap;
  osd_pkg::osd_tap_t [3:0][CFG.ntaps-1:0]      taps;
} osd_bank_req_t;

typedef struct packed {
  logic                                   active;        // bank of the next beat
  logic                                   swap_pending;
  logic                                   load_ok;       // a load now is taken
} osd_bank_rsp_t;

// -----------------------------------------------------------------------------
// LLR stream, [symbol][pol][llr], AXI4-Stream without TREADY
// -----------------------------------------------------------------------------
typedef struct packed {
  logic                                   cut;       // closing beat of a cut superframe
  logic                                   sof;
  logic                                   mod16;
  logic [CFG.p-1:0]                       payload;   // payload symbol positions
} osd_llr_user_t;

typedef struct packed {
  logic                                                     tvalid;
  logic [CFG.p-1:0][1:0][3:0][osd_pkg::LLR_W-1:0]           tdata;
  osd_llr_user_t                                            tuser;
  logic                                                     tlast;
} osd_llr_axis_t;

// -----------------------------------------------------------------------------
// Status stream, one beat per superframe
// -----------------------------------------------------------------------------
typedef struct packed {
  logic                                   tvalid;
  osd_pkg::osd_status_t                   tdata;
  logic                                   tlast;
} osd_sts_axis_t;
