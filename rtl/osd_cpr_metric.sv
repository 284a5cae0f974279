// =============================================================================
// osd_cpr_metric.sv : test-phase metrics and fourth power of one symbol
// =============================================================================

module osd_cpr_metric
  import osd_pkg::*;
  import osd_cpr_trig_pkg::*;
(
    input logic clk,

    // Tracker output symbol and its reduced copy
    input osd_sym_t       u,
    input logic     [7:0] v_re,
    input logic     [7:0] v_im,

    // Level distance per test phase and fourth-power term, four cycles later
    output logic        [BPS_PHASES-1:0][7:0] metric,
    output logic signed [          16:0]      vv_re,
    output logic signed [          16:0]      vv_im
);

  // ---------------------------------------------------------------------------
  // Sizes and formats
  // ---------------------------------------------------------------------------
  localparam int unsigned NK = BPS_PHASES;
  localparam int unsigned ROT_W = 14;
  localparam int unsigned RPROD_W = 24;
  localparam int unsigned MET_W = 8;
  localparam int unsigned DIM_W = 7;
  localparam int unsigned SQ_W = 18;
  localparam int unsigned W_W = 11;
  localparam int unsigned Q4P_W = 23;
  localparam int unsigned G_W = 17;

  typedef logic signed [RPROD_W-1:0] rprod_t;
  typedef logic signed [ROT_W-1:0] rot_t;
  typedef logic signed [SQ_W-1:0] sq_t;
  typedef logic signed [Q4P_W-1:0] q4p_t;
  typedef logic signed [W_W-1:0] w_t;

  // The sines are the cosines in reverse order, so each product of the
  // symbol with a table value is formed once.
  for (genvar k = 0; k < NK; k++) begin : g_table_check
    if (BPS_SIN[k] != ((k == 0) ? 12'sd0 : BPS_COS[(NK-k)%NK])) begin : g_fail
      $fatal(1, "osd_cpr_metric: BPS_SIN[%0d] is not BPS_COS[%0d]", k, NK - k);
    end
  end

  // ---------------------------------------------------------------------------
  // Distance to the nearest 16QAM level, one dimension
  // ---------------------------------------------------------------------------
  function automatic logic [DIM_W-1:0] level_dist(input rot_t a);
    rot_t err;
    rot_t mag;
    if (a >= rot_t'(256)) err = a - rot_t'(384);
    else if (a >= rot_t'(0)) err = a - rot_t'(128);
    else if (a >= -rot_t'(256)) err = a + rot_t'(128);
    else err = a + rot_t'(384);
    mag = (err < 0) ? -err : err;
    return (mag > rot_t'(127)) ? DIM_W'(127) : mag[DIM_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Test-phase rotation and fourth-power products
  // ---------------------------------------------------------------------------
  rprod_t [NK-1:0] m1_re_q;
  rprod_t [NK-1:0] m1_im_q;
  sq_t             v1_rr;
  sq_t             v1_ii;
  sq_t             v1_ri;

  always_ff @(posedge clk) begin
    for (int k = 0; k < NK; k++) begin
      m1_re_q[k] <= rprod_t'(u.re) * rprod_t'(BPS_COS[k]);
      m1_im_q[k] <= rprod_t'(u.im) * rprod_t'(BPS_COS[k]);
    end
    v1_rr <= sq_t'($signed(v_re)) * sq_t'($signed(v_re));
    v1_ii <= sq_t'($signed(v_im)) * sq_t'($signed(v_im));
    v1_ri <= sq_t'($signed(v_re)) * sq_t'($signed(v_im));
  end

  // Products with the sine of each test phase
  rprod_t [NK-1:0] m1_us_re;
  rprod_t [NK-1:0] m1_us_im;

  always_comb begin
    m1_us_re[0] = '0;
    m1_us_im[0] = '0;
    for (int k = 1; k < NK; k++) begin
      m1_us_re[k] = m1_re_q[NK-k];
      m1_us_im[k] = m1_im_q[NK-k];
    end
  end

  // ---------------------------------------------------------------------------
  // Rotated symbols and squares
  // ---------------------------------------------------------------------------
  rot_t [NK-1:0] m2_a;
  rot_t [NK-1:0] m2_b;
  w_t            v2_re;
  w_t            v2_im;

  always_ff @(posedge clk) begin
    for (int k = 0; k < NK; k++) begin
      m2_a[k] <= ROT_W'((m1_re_q[k] + m1_us_im[k] + rprod_t'(512)) >>> 10);
      m2_b[k] <= ROT_W'((m1_im_q[k] - m1_us_re[k] + rprod_t'(512)) >>> 10);
    end
    v2_re <= W_W'((v1_rr - v1_ii + sq_t'(32)) >>> 6);
    v2_im <= W_W'((sq_t'(2) * v1_ri + sq_t'(32)) >>> 6);
  end

  // ---------------------------------------------------------------------------
  // Level distances and fourth-power products
  // ---------------------------------------------------------------------------
  logic [NK-1:0][DIM_W-1:0] m3_da;
  logic [NK-1:0][DIM_W-1:0] m3_db;
  q4p_t                     v3_rr;
  q4p_t                     v3_ii;
  q4p_t                     v3_ri;

  always_ff @(posedge clk) begin
    for (int k = 0; k < NK; k++) begin
      m3_da[k] <= level_dist(m2_a[k]);
      m3_db[k] <= level_dist(m2_b[k]);
    end
    v3_rr <= q4p_t'(v2_re) * q4p_t'(v2_re);
    v3_ii <= q4p_t'(v2_im) * q4p_t'(v2_im);
    v3_ri <= q4p_t'(v2_re) * q4p_t'(v2_im);
  end

  // ---------------------------------------------------------------------------
  // Metrics and fourth-power terms
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int k = 0; k < NK; k++) begin
      metric[k] <= MET_W'(m3_da[k]) + MET_W'(m3_db[k]);
    end
    vv_re <= G_W'((v3_rr - v3_ii + q4p_t'(8)) >>> 4);
    vv_im <= G_W'((q4p_t'(2) * v3_ri + q4p_t'(8)) >>> 4);
  end

endmodule
