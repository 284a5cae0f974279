// =============================================================================
// osd_acq_pkg.sv : acquisition FFT number formats and helpers
// =============================================================================

package osd_acq_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned FFT_POINTS = 256;
  localparam int unsigned FFT_W = 16;
  localparam int unsigned TW_FRAC = 14;
  localparam int unsigned PERIODOGRAMS = 8;
  localparam int unsigned POWER_SHIFT = 4;
  localparam int unsigned ACC_W = 31;
  localparam int unsigned SUM_W = ACC_W + 8;
  localparam int unsigned INTERP_FRAC = 8;
  localparam int unsigned BIN_SHIFT = 21;
  localparam int unsigned STEP_SHIFT = 12;

  // FFT latency in advances, column input to output, for P columns
  function automatic int unsigned fft_latency(input int unsigned p);
    int unsigned points;
    int unsigned latency;
    points  = FFT_POINTS / p;
    latency = points - 1 + 3 * $clog2(points) + 3 + 3 * $clog2(p);
    return latency;
  endfunction

  // ---------------------------------------------------------------------------
  // Complex sample, I in the upper half like the twiddle words
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [FFT_W-1:0] re;
    logic signed [FFT_W-1:0] im;
  } cpx_t;

  // Twiddle c + jd of the three-product form, with its two pre-adds. Table
  // entries lie within +-16384, so c + d and d - c fit in 16 bits.
  typedef struct packed {
    logic signed [FFT_W-1:0] re;
    logic signed [FFT_W-1:0] sum;
    logic signed [FFT_W-1:0] diff;
  } twiddle_sums_t;

  // Products of u = a + jb with a twiddle: (a + b) c, b (c + d), a (d - c)
  typedef struct packed {
    logic signed [2*FFT_W:0]   common;
    logic signed [2*FFT_W-1:0] re_term;
    logic signed [2*FFT_W-1:0] im_term;
  } cprod_t;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------
  function automatic logic signed [FFT_W-1:0] sat16(input logic signed [39:0] value);
    if (value > 40'sd32767) begin
      return 16'sh7fff;
    end
    if (value < -40'sd32768) begin
      return -16'sh8000;
    end
    return value[FFT_W-1:0];
  endfunction

  function automatic logic signed [FFT_W-1:0] half(input logic signed [FFT_W:0] value);
    return FFT_W'(({value[FFT_W], value} + (FFT_W + 2)'(1)) >> 1);
  endfunction

  function automatic cpx_t half_sum(input cpx_t a, input cpx_t b);
    cpx_t result;
    result.re = half((FFT_W + 1)'(a.re) + (FFT_W + 1)'(b.re));
    result.im = half((FFT_W + 1)'(a.im) + (FFT_W + 1)'(b.im));
    return result;
  endfunction

  function automatic cpx_t half_diff(input cpx_t a, input cpx_t b);
    cpx_t result;
    result.re = half((FFT_W + 1)'(a.re) - (FFT_W + 1)'(b.re));
    result.im = half((FFT_W + 1)'(a.im) - (FFT_W + 1)'(b.im));
    return result;
  endfunction

  // Data pre-add of a twiddle product, registered with the data
  function automatic logic signed [FFT_W:0] data_preadd(input cpx_t u);
    return (FFT_W + 1)'(u.re) + (FFT_W + 1)'(u.im);
  endfunction

  function automatic twiddle_sums_t twiddle_sums(input cpx_t tw);
    twiddle_sums_t result;
    result.re   = tw.re;
    result.sum  = tw.re + tw.im;
    result.diff = tw.im - tw.re;
    return result;
  endfunction

  // Three products in place of four. (a + b) c - b (c + d) = ac - bd and
  // (a + b) c + a (d - c) = ad + bc hold exactly in integers, so the rounded
  // result is that of the four-product form.
  function automatic cprod_t cmul_products(input cpx_t u, input logic signed [FFT_W:0] u_sum,
                                           input twiddle_sums_t tw);
    cprod_t result;
    result.common  = u_sum * tw.re;
    result.re_term = u.im * tw.sum;
    result.im_term = u.re * tw.diff;
    return result;
  endfunction

  function automatic cpx_t cmul_round(input cprod_t p);
    localparam logic signed [39:0] HALF_LSB = 40'sd1 <<< (TW_FRAC - 1);
    cpx_t result;
    result.re = sat16((40'(p.common) - 40'(p.re_term) + HALF_LSB) >>> TW_FRAC);
    result.im = sat16((40'(p.common) + 40'(p.im_term) + HALF_LSB) >>> TW_FRAC);
    return result;
  endfunction

  // Product with the table entry 64 q, (-j)^q, rounded like cmul_round. The
  // entry is exactly 2^TW_FRAC, so only the negation can saturate.
  function automatic cpx_t cmul_turn(input cpx_t u, input logic [1:0] quadrant);
    cpx_t result;
    case (quadrant)
      2'd0: begin
        result = u;
      end
      2'd1: begin
        result.re = u.im;
        result.im = sat16(-40'(u.re));
      end
      2'd2: begin
        result.re = sat16(-40'(u.re));
        result.im = sat16(-40'(u.im));
      end
      default: begin
        result.re = sat16(-40'(u.im));
        result.im = u.re;
      end
    endcase
    return result;
  endfunction

  function automatic logic [7:0] bitrev(input logic [7:0] value, input int unsigned bits);
    logic [7:0] result;
    result = '0;
    for (int b = 0; b < 8; b++) begin
      if (b < bits) begin
        result[bits-1-b] = value[b];
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Twiddles from the quarter-circle table
  // ---------------------------------------------------------------------------
  function automatic cpx_t twiddle_base(input logic [5:0] offset);
    return cpx_t'(osd_acq_twiddle_pkg::TWIDDLE_QUARTER[offset]);
  endfunction

  // Entry 64 q + r is entry r times (-j)^q. Table values lie within +-16384,
  // so the negations cannot overflow.
  function automatic cpx_t twiddle_turn(input cpx_t base, input logic [1:0] quadrant);
    cpx_t result;
    case (quadrant)
      2'd0: begin
        result = base;
      end
      2'd1: begin
        result.re = base.im;
        result.im = -base.re;
      end
      2'd2: begin
        result.re = -base.re;
        result.im = -base.im;
      end
      default: begin
        result.re = -base.im;
        result.im = base.re;
      end
    endcase
    return result;
  endfunction

  function automatic cpx_t twiddle_at(input logic [7:0] exponent);
    return twiddle_turn(twiddle_base(exponent[5:0]), exponent[7:6]);
  endfunction

endpackage
