// =============================================================================
// osd_upd_cmd.sv : tap commands of one context
// =============================================================================

module osd_upd_cmd
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    // Pending commands
    input logic       init,
    input logic       orth,
    input logic [1:0] shift_row,

    input  osd_mtap_t [3:0][CFG.ntaps-1:0] taps,
    output osd_mtap_t [3:0][CFG.ntaps-1:0] result
);

  localparam int unsigned NTAPS = CFG.ntaps;
  localparam int CENTRE = 2 * (NTAPS / 4);
  // Mirror about the centre tap, not the array middle, so X and Y keep one delay
  localparam int MIRROR = 2 * CENTRE;

  localparam logic signed [MTAP_W-1:0] SPIKE = 24'sh400000;
  localparam logic signed [MTAP_W-1:0] MTAP_MAX = 24'sh7fffff;
  localparam logic signed [MTAP_W-1:0] MTAP_MIN = 24'sh800000;

  typedef osd_mtap_t [3:0][NTAPS-1:0] taps_t;

  function automatic logic signed [MTAP_W-1:0] neg24(input logic signed [MTAP_W-1:0] value);
    return (value == MTAP_MIN) ? MTAP_MAX : -value;
  endfunction

  // Commands in their fixed order: init, orth, shift
  always_comb begin
    taps_t start;
    taps_t orthed;
    if (init) begin
      start = '0;
      start[0][CENTRE].re = SPIKE;
      start[3][CENTRE].re = SPIKE;
    end else begin
      start = taps;
    end
    orthed = start;
    if (orth) begin
      orthed[2] = '0;
      orthed[3] = '0;
      for (int k = 0; k <= MIRROR; k++) begin
        orthed[2][k].re = neg24(start[1][MIRROR-k].re);
        orthed[2][k].im = start[1][MIRROR-k].im;
        orthed[3][k].re = start[0][MIRROR-k].re;
        orthed[3][k].im = neg24(start[0][MIRROR-k].im);
      end
    end
    result = orthed;
    for (int unsigned row = 0; row < 2; row++) begin
      if (shift_row[row]) begin
        for (int unsigned part = 0; part < 2; part++) begin
          result[2*row+part] = '0;
          for (int k = 2; k < NTAPS; k++) begin
            result[2*row+part][k] = orthed[2*row+part][k-2];
          end
        end
      end
    end
  end

endmodule
