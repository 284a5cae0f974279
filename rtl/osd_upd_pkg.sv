// =============================================================================
// osd_upd_pkg.sv : tap-update engine formats and helpers
// =============================================================================

package osd_upd_pkg;

  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int unsigned G_W = 16;  // product tap and error
  localparam int unsigned PROD_W = G_W + SMP_W;

  typedef logic signed [G_W-1:0] g_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [G_W:0] gsum_t;  // sum of both parts of a tap or error

  typedef struct packed {
    g_t re;
    g_t im;
  } cg_t;

  // ---------------------------------------------------------------------------
  // Adder tree depth, four terms per stage
  // ---------------------------------------------------------------------------
  function automatic int unsigned tree_levels(input int unsigned terms_in);
    int unsigned n;
    int unsigned levels;
    n      = terms_in;
    levels = 0;
    while (n > 1) begin
      n      = (n + 3) / 4;
      levels = levels + 1;
    end
    return levels;
  endfunction

  // ---------------------------------------------------------------------------
  // Product with a tap offset, shifted adds of the constant's bits
  // ---------------------------------------------------------------------------
  function automatic logic signed [39:0] scale_offset(input logic signed [39:0] value,
                                                      input int offset);
    logic signed [39:0] sum;
    int unsigned        magnitude;
    magnitude = (offset < 0) ? -offset : offset;
    sum = '0;
    for (int unsigned b = 0; b < 5; b++) begin
      if (magnitude[b]) begin
        sum = sum + (value <<< b);
      end
    end
    return (offset < 0) ? -sum : sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Saturation
  // ---------------------------------------------------------------------------
  function automatic g_t sat16_from(input logic signed [39:0] value);
    if (value > 40'sd32767) begin
      return 16'sh7fff;
    end else if (value < -40'sd32768) begin
      return 16'sh8000;
    end
    return g_t'(value);
  endfunction

  function automatic logic signed [MTAP_W-1:0] sat24_from(input logic signed [39:0] value);
    if (value > 40'sd8388607) begin
      return 24'sh7fffff;
    end else if (value < -40'sd8388608) begin
      return 24'sh800000;
    end
    return MTAP_W'(value);
  endfunction

endpackage
