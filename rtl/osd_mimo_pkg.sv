// =============================================================================
// osd_mimo_pkg.sv : input rotator formats of osd_mimo
// =============================================================================

package osd_mimo_pkg;

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int unsigned ROT_W = 14;  // applied rotator entry I and Q
  localparam int unsigned ROT_FRAC = 12;
  localparam int unsigned RACC_W = 22;  // rotator accumulator I and Q
  localparam int unsigned RACC_FRAC = 20;
  localparam int unsigned EPS_W = 16;  // back-projected error I and Q
  localparam int unsigned ROT_LAT = 2;  // accepted beat to butterfly entry
  localparam int unsigned ROT_SPAN = 1;  // gradient taps each side of the centre
  localparam int unsigned ROT_TAPS = 2 * ROT_SPAN + 1;

  localparam logic signed [ROT_W-1:0] ROT_ONE = ROT_W'(1 << ROT_FRAC);
  localparam logic signed [RACC_W-1:0] RACC_ONE = RACC_W'(1 << RACC_FRAC);

  typedef struct packed {
    logic signed [ROT_W-1:0] re;
    logic signed [ROT_W-1:0] im;
  } osd_rot_t;

  // Indexed [rotated polarization][input polarization]
  typedef osd_rot_t [1:0][1:0] osd_rot_mat_t;

  function automatic osd_rot_mat_t rot_identity();
    osd_rot_mat_t value;
    value          = '0;
    value[0][0].re = ROT_ONE;
    value[1][1].re = ROT_ONE;
    return value;
  endfunction

endpackage
