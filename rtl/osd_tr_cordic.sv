// =============================================================================
// osd_tr_cordic.sv : vectoring CORDIC, timing error from the angle
// =============================================================================

module osd_tr_cordic #(
    parameter int unsigned IN_W  = 16,
    parameter int unsigned ERR_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic active,

    input logic                   in_valid,
    input logic                   in_used,
    input logic                   in_trace,
    input logic signed [IN_W-1:0] in_re,
    input logic signed [IN_W-1:0] in_im,

    output logic                    err_valid,
    output logic                    err_used,
    output logic signed [ERR_W-1:0] err
);

  localparam int unsigned STEPS = 12;
  localparam int unsigned XY_W = IN_W + 4;
  localparam int unsigned Z_W = 18;
  localparam int signed HALF_TURN = 1 << 15;
  localparam int signed ERR_MAX = (1 << (ERR_W - 1)) - 1;

  typedef logic signed [XY_W-1:0] xy_t;
  typedef logic signed [Z_W-1:0] z_t;

  // atan(2^-i) in units of 2^-16 turn
  localparam z_t ATAN[STEPS] = '{
      z_t'(8192),
      z_t'(4836),
      z_t'(2555),
      z_t'(1297),
      z_t'(651),
      z_t'(326),
      z_t'(163),
      z_t'(81),
      z_t'(41),
      z_t'(20),
      z_t'(10),
      z_t'(5)
  };

  // ---------------------------------------------------------------------------
  // Right half plane
  // ---------------------------------------------------------------------------
  logic valid_q[STEPS+1];
  logic used_q [STEPS+1];
  logic trace_q[STEPS+1];
  xy_t  x_q    [STEPS+1];
  xy_t  y_q    [STEPS+1];
  z_t   z_q    [STEPS+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s <= STEPS; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= in_valid && active;
      for (int unsigned s = 1; s <= STEPS; s++) begin
        valid_q[s] <= valid_q[s-1] && active;
      end
    end
  end

  always_ff @(posedge clk) begin
    xy_t x_in;
    xy_t y_in;
    x_in = xy_t'(in_re) <<< 2;
    y_in = xy_t'(in_im) <<< 2;
    used_q[0]  <= in_used;
    trace_q[0] <= in_trace;
    if (!in_re[IN_W-1]) begin
      x_q[0] <= x_in;
      y_q[0] <= y_in;
      z_q[0] <= '0;
    end else begin
      x_q[0] <= -x_in;
      y_q[0] <= -y_in;
      z_q[0] <= in_im[IN_W-1] ? -z_t'(HALF_TURN) : z_t'(HALF_TURN);
    end
  end

  // ---------------------------------------------------------------------------
  // Micro-rotations, one per stage
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < STEPS; i++) begin : g_step
    always_ff @(posedge clk) begin
      used_q[i+1]  <= used_q[i];
      trace_q[i+1] <= trace_q[i];
      if (!y_q[i][XY_W-1]) begin
        x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] + ATAN[i];
      end else begin
        x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] - ATAN[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error in 2^-12 sample, positive when sampling early
  // ---------------------------------------------------------------------------
  // A turn of the trace is two samples, a turn of the determinant one
  logic                    err_valid_q;
  logic                    err_used_q;
  logic signed [ERR_W-1:0] err_q;
  z_t                      negated;

  assign negated = trace_q[STEPS] ? -((z_q[STEPS] + z_t'(4)) >>> 3)
                                  : -((z_q[STEPS] + z_t'(8)) >>> 4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= valid_q[STEPS] && active;
    end
  end

  always_ff @(posedge clk) begin
    err_used_q <= used_q[STEPS];
    if (negated > z_t'(ERR_MAX)) begin
      err_q <= ERR_W'(ERR_MAX);
    end else if (negated < -z_t'(ERR_MAX + 1)) begin
      err_q <= ERR_W'(-(ERR_MAX + 1));
    end else begin
      err_q <= ERR_W'(negated);
    end
  end

  assign err_valid = err_valid_q;
  assign err_used  = err_used_q;
  assign err       = err_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_right_half_plane;
    @(posedge clk) disable iff (!rst_n) valid_q[0] |-> !x_q[0][XY_W-1];
  endproperty
  a_right_half_plane :
  assert property (p_right_half_plane);

  // The pipeline depth is checked directly
  /* verilator lint_off TICKCOUNT */
  property p_error_after_vector;
    @(posedge clk) disable iff (!rst_n) err_valid_q |-> $past(
        in_valid, STEPS + 2
    );
  endproperty
  a_error_after_vector :
  assert property (p_error_after_vector);
  /* verilator lint_on TICKCOUNT */
`endif

endmodule
