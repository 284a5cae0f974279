// =============================================================================
// osd_demap_sym.sv : LLRs and error energy of one symbol
// =============================================================================

module osd_demap_sym
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    input logic clk,

    // Stage 0
    input osd_sym_t                    sym,
    input logic                        mod16,
    input logic     [             7:0] scale,
    input logic     [GAIN_BOUND_W-1:0] bound,

    // Stage 1
    output logic        [            4:0] weight,
    output logic signed [GAIN_TERM_W-1:0] gain_term,
    output logic        [            4:0] gain_weight,

    // Stage 3
    output logic [        3:0][LLR_W-1:0] llr,
    output logic                          sat,
    output logic [2*SYM_W-2:0]            err_energy
);

  localparam int unsigned METRIC_W = 14;
  localparam int unsigned PRODUCT_W = METRIC_W + 9;
  localparam int unsigned SQUARE_W = 2 * SYM_W - 2;
  localparam int signed TWO_D = 2 * CONST_D;
  localparam int signed THREE_D = 3 * CONST_D;
  localparam int signed LLR_MAX = 31;
  localparam int unsigned ROUND_SHIFT = 12;

  // ---------------------------------------------------------------------------
  // Stage 1: metrics, decisions and errors
  // ---------------------------------------------------------------------------
  logic signed [   METRIC_W-1:0] metric_d      [4];
  logic signed [      SYM_W-1:0] error_d       [2];
  logic        [            4:0] weight_d;
  logic signed [GAIN_TERM_W-1:0] term_d;
  logic        [            4:0] term_weight_d;

  logic signed [   METRIC_W-1:0] metric_q      [4];
  logic signed [      SYM_W-1:0] error_q       [2];
  logic        [            7:0] scale_q;

  always_comb begin
    logic signed [METRIC_W-1:0] x;
    logic signed [METRIC_W-1:0] mag;
    logic signed [METRIC_W-1:0] level;
    logic signed [METRIC_W-1:0] edge_level;
    logic signed [METRIC_W-1:0] term;
    logic                       outer;
    logic                       gain_outer;

    weight_d      = '0;
    term_d        = '0;
    term_weight_d = '0;
    edge_level    = METRIC_W'({1'b0, bound});
    for (int dim = 0; dim < 2; dim++) begin
      x          = (dim == 0) ? METRIC_W'(sym.re) : METRIC_W'(sym.im);
      mag        = x[METRIC_W-1] ? -x : x;
      outer      = !mod16 || (mag > METRIC_W'(TWO_D));
      gain_outer = !mod16 || (mag > edge_level);

      // Max-log metrics over 4gD, boundaries at the gain-scaled T
      if (mod16) begin
        if (x > edge_level) begin
          metric_d[dim] = (x <<< 1) - edge_level;
        end else if (x < -edge_level) begin
          metric_d[dim] = (x <<< 1) + edge_level;
        end else begin
          metric_d[dim] = x;
        end
        metric_d[dim+2] = mag - edge_level;
      end else begin
        metric_d[dim]   = x + (x <<< 1);
        metric_d[dim+2] = '0;
      end

      // Hard decision and error
      level = outer ? METRIC_W'(THREE_D) : METRIC_W'(CONST_D);
      if (x[METRIC_W-1]) begin
        level = -level;
      end
      error_d[dim]  = SYM_W'(x - level);
      weight_d      = weight_d + (outer ? 5'd9 : 5'd1);

      // Gain terms d*x and d*d against the gain-scaled levels
      term          = gain_outer ? (mag + (mag <<< 1)) : mag;
      term_d        = term_d + GAIN_TERM_W'(term);
      term_weight_d = term_weight_d + (gain_outer ? 5'd9 : 5'd1);
    end
  end

  always_ff @(posedge clk) begin
    metric_q    <= metric_d;
    error_q     <= error_d;
    scale_q     <= scale;
    weight      <= weight_d;
    gain_term   <= term_d;
    gain_weight <= term_weight_d;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: scale products and squares
  // ---------------------------------------------------------------------------
  logic signed [PRODUCT_W-1:0] product_q[4];
  logic        [ SQUARE_W-1:0] square_q [2];

  always_ff @(posedge clk) begin
    for (int b = 0; b < 4; b++) begin
      product_q[b] <= PRODUCT_W'(metric_q[b]) * $signed({1'b0, scale_q});
    end
    for (int dim = 0; dim < 2; dim++) begin
      square_q[dim] <= SQUARE_W'(error_q[dim] * error_q[dim]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: rounding, saturation and error energy
  // ---------------------------------------------------------------------------
  logic [3:0][LLR_W-1:0] llr_d;
  logic                  sat_d;

  always_comb begin
    logic signed [PRODUCT_W-1:0] half;
    logic signed [PRODUCT_W-1:0] rounded;
    sat_d = 1'b0;
    for (int b = 0; b < 4; b++) begin
      // Ties away from zero
      half    = product_q[b][PRODUCT_W-1] ? PRODUCT_W'((1 << (ROUND_SHIFT - 1)) - 1)
                                          : PRODUCT_W'(1 << (ROUND_SHIFT - 1));
      rounded = (product_q[b] + half) >>> ROUND_SHIFT;

      // A non-zero product never rounds to a zero LLR
      if ((rounded == '0) && (product_q[b] != '0)) begin
        rounded = product_q[b][PRODUCT_W-1] ? -PRODUCT_W'(1) : PRODUCT_W'(1);
      end

      if (rounded > PRODUCT_W'(LLR_MAX)) begin
        llr_d[b] = LLR_W'(LLR_MAX);
        sat_d    = 1'b1;
      end else if (rounded < -PRODUCT_W'(LLR_MAX)) begin
        llr_d[b] = LLR_W'(-LLR_MAX);
        sat_d    = 1'b1;
      end else begin
        llr_d[b] = LLR_W'(rounded);
      end
    end
  end

  always_ff @(posedge clk) begin
    llr        <= llr_d;
    sat        <= sat_d;
    err_energy <= (2 * SYM_W - 1)'(square_q[0]) + (2 * SYM_W - 1)'(square_q[1]);
  end

  initial begin
    assert (CFG.p >= 1 && SYM_W + 2 <= METRIC_W)
    else $fatal(1, "symbol width exceeds the metric width");
  end

endmodule
