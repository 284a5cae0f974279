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
  localparam int unsigned PART_W = SYM_W + 11;
  localparam int unsigned FRAC_W = 10;
  localparam int unsigned TERM_IDX_W = $clog2(BPS_PHASES * BPS_TERMS);
  localparam int unsigned MET_W = 8;
  localparam int unsigned DIM_W = 7;
  localparam int unsigned SQ_W = 18;
  localparam int unsigned W_W = 11;
  localparam int unsigned Q4P_W = 23;
  localparam int unsigned G_W = 17;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [ROT_W-1:0] rot_t;
  typedef logic signed [SQ_W-1:0] sq_t;
  typedef logic signed [Q4P_W-1:0] q4p_t;
  typedef logic signed [W_W-1:0] w_t;

  localparam part_t ROUND = part_t'(1) <<< (FRAC_W - 1);

  // ---------------------------------------------------------------------------
  // Constant table checks
  // ---------------------------------------------------------------------------
  // The sines are the cosines in reverse order, so each product of the
  // symbol with a table value is formed once. Phase 0 passes the symbol.
  for (genvar k = 0; k < NK; k++) begin : g_table_check
    if (BPS_SIN[k] != ((k == 0) ? 12'sd0 : BPS_COS[(NK-k)%NK])) begin : g_fail
      $fatal(1, "osd_cpr_metric: BPS_SIN[%0d] is not BPS_COS[%0d]", k, NK - k);
    end
  end

  if (BPS_COS[0] != 12'sd1024) begin : g_zero_fail
    $fatal(1, "osd_cpr_metric: BPS_COS[0] is not 1024");
  end

  function automatic int odd_multiple(input int index);
    return (index == 0) ? 1 : (1 << BPS_ODD_SHIFT[index-1]) + (BPS_ODD_NEG[index-1] ? -1 : 1);
  endfunction

  function automatic int term_value(input logic [TERM_IDX_W-1:0] index);
    int value;
    if (BPS_TERM_OPND[index] < 0) return 0;
    value = odd_multiple(BPS_TERM_OPND[index]) << BPS_TERM_SHIFT[index];
    return BPS_TERM_NEG[index] ? -value : value;
  endfunction

  for (genvar k = 1; k < NK; k++) begin : g_term_check
    localparam int unsigned Base = k * BPS_TERMS;
    localparam int PartA = term_value(TERM_IDX_W'(Base)) + term_value(TERM_IDX_W'(Base + 1));
    localparam int PartB = term_value(TERM_IDX_W'(Base + 2)) + term_value(TERM_IDX_W'(Base + 3));
    localparam int Total = BPS_B_NEG[k] ? PartA - PartB : PartA + PartB;
    if (Total != int'(BPS_COS[k])) begin : g_fail
      $fatal(1, "osd_cpr_metric: terms of phase %0d give %0d", k, Total);
    end
    if (BPS_TERM_OPND[Base] < 0 || BPS_TERM_NEG[Base] || BPS_TERM_NEG[Base+2]) begin : g_sign_fail
      $fatal(1, "osd_cpr_metric: first term of a partial of phase %0d", k);
    end
    if (BPS_TERM_OPND[Base+2] >= 0 && BPS_TERM_SHIFT[Base] < FRAC_W) begin : g_round_fail
      $fatal(1, "osd_cpr_metric: split phase %0d has no whole term", k);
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
  // Odd multiples of the symbol
  // ---------------------------------------------------------------------------
  part_t re_odd[BPS_ODDS+1];
  part_t im_odd[BPS_ODDS+1];

  assign re_odd[0] = part_t'(u.re);
  assign im_odd[0] = part_t'(u.im);

  for (genvar n = 1; n <= BPS_ODDS; n++) begin : g_odd
    if (BPS_ODD_NEG[n-1]) begin : g_minus
      assign re_odd[n] = (re_odd[0] <<< BPS_ODD_SHIFT[n-1]) - re_odd[0];
      assign im_odd[n] = (im_odd[0] <<< BPS_ODD_SHIFT[n-1]) - im_odd[0];
    end else begin : g_plus
      assign re_odd[n] = (re_odd[0] <<< BPS_ODD_SHIFT[n-1]) + re_odd[0];
      assign im_odd[n] = (im_odd[0] <<< BPS_ODD_SHIFT[n-1]) + im_odd[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Partial products, then whole products
  // ---------------------------------------------------------------------------
  // The rounding constant of the rotation rides in the product of the
  // imaginary part, which both rotated outputs that use it add. It is merged
  // into a whole 1024 term where the phase has one, and added to the whole
  // product otherwise.
  logic signed [SYM_W-1:0] m1_re;
  logic signed [SYM_W-1:0] m1_im;
  part_t                   m2_re_prod[NK];
  part_t                   m2_im_prod[NK];

  always_ff @(posedge clk) begin
    m1_re <= u.re;
    m1_im <= u.im;
  end

  assign m2_re_prod[0] = '0;
  assign m2_im_prod[0] = '0;

  for (genvar k = 1; k < NK; k++) begin : g_phase
    localparam int unsigned Base = k * BPS_TERMS;
    localparam bit Whole = BPS_TERM_SHIFT[Base] >= FRAC_W;

    // Terms
    part_t re_term[BPS_TERMS];
    part_t im_term[BPS_TERMS];

    for (genvar t = 0; t < BPS_TERMS; t++) begin : g_term
      if (BPS_TERM_OPND[Base+t] < 0) begin : g_none
        assign re_term[t] = '0;
        assign im_term[t] = '0;
      end else if (t == 0 && Whole) begin : g_round
        assign re_term[t] = re_odd[BPS_TERM_OPND[Base+t]] <<< BPS_TERM_SHIFT[Base+t];
        assign im_term[t] = (im_odd[BPS_TERM_OPND[Base+t]] <<< BPS_TERM_SHIFT[Base+t]) | ROUND;
      end else begin : g_plain
        assign re_term[t] = re_odd[BPS_TERM_OPND[Base+t]] <<< BPS_TERM_SHIFT[Base+t];
        assign im_term[t] = im_odd[BPS_TERM_OPND[Base+t]] <<< BPS_TERM_SHIFT[Base+t];
      end
    end

    // Partials A and B from terms 0 and 1, and 2 and 3
    for (genvar h = 0; h < 2; h++) begin : g_partial
      localparam int unsigned First = Base + 2 * h;

      if (BPS_TERM_OPND[First] >= 0) begin : g_used
        part_t re_q;
        part_t im_q;

        if (BPS_TERM_OPND[First+1] < 0) begin : g_one
          always_ff @(posedge clk) begin
            re_q <= re_term[2*h];
            im_q <= im_term[2*h];
          end
        end else if (BPS_TERM_NEG[First+1]) begin : g_minus
          always_ff @(posedge clk) begin
            re_q <= re_term[2*h] - re_term[2*h+1];
            im_q <= im_term[2*h] - im_term[2*h+1];
          end
        end else begin : g_plus
          always_ff @(posedge clk) begin
            re_q <= re_term[2*h] + re_term[2*h+1];
            im_q <= im_term[2*h] + im_term[2*h+1];
          end
        end
      end
    end

    // Whole products
    if (BPS_TERM_OPND[Base+2] < 0) begin : g_one_part
      assign m2_re_prod[k] = g_partial[0].g_used.re_q;
      if (Whole) begin : g_merged
        assign m2_im_prod[k] = g_partial[0].g_used.im_q;
      end else begin : g_round
        assign m2_im_prod[k] = g_partial[0].g_used.im_q + ROUND;
      end
    end else if (BPS_B_NEG[k]) begin : g_minus
      assign m2_re_prod[k] = g_partial[0].g_used.re_q - g_partial[1].g_used.re_q;
      assign m2_im_prod[k] = g_partial[0].g_used.im_q - g_partial[1].g_used.im_q;
    end else begin : g_plus
      assign m2_re_prod[k] = g_partial[0].g_used.re_q + g_partial[1].g_used.re_q;
      assign m2_im_prod[k] = g_partial[0].g_used.im_q + g_partial[1].g_used.im_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Rotated symbols and squares
  // ---------------------------------------------------------------------------
  sq_t v1_rr;
  sq_t v1_ii;
  sq_t v1_ri;
  rot_t [NK-1:0] m2_a;
  rot_t [NK-1:0] m2_b;
  w_t v2_re;
  w_t v2_im;

  always_ff @(posedge clk) begin
    v1_rr <= sq_t'($signed(v_re)) * sq_t'($signed(v_re));
    v1_ii <= sq_t'($signed(v_im)) * sq_t'($signed(v_im));
    v1_ri <= sq_t'($signed(v_re)) * sq_t'($signed(v_im));
  end

  always_ff @(posedge clk) begin
    m2_a[0] <= rot_t'(m1_re);
    m2_b[0] <= rot_t'(m1_im);
    for (int k = 1; k < NK; k++) begin
      m2_a[k] <= ROT_W'((m2_re_prod[k] + m2_im_prod[NK-k]) >>> FRAC_W);
      m2_b[k] <= ROT_W'((m2_im_prod[k] - m2_re_prod[NK-k]) >>> FRAC_W);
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

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Shifts and adds against the products with the constant tables, from the
  // third cycle on because the pipeline is not reset
  localparam int unsigned REF_W = 2 * SYM_W;

  typedef logic signed [REF_W-1:0] ref_t;

  rot_t [NK-1:0] ref_a;
  rot_t [NK-1:0] ref_b;

  always_comb begin
    for (int k = 0; k < NK; k++) begin
      ref_t sum_a;
      ref_t sum_b;
      sum_a = ref_t'(u.re) * ref_t'(BPS_COS[k]) + ref_t'(u.im) * ref_t'(BPS_SIN[k]);
      sum_b = ref_t'(u.im) * ref_t'(BPS_COS[k]) - ref_t'(u.re) * ref_t'(BPS_SIN[k]);
      ref_a[k] = ROT_W'((sum_a + ref_t'(ROUND)) >>> FRAC_W);
      ref_b[k] = ROT_W'((sum_b + ref_t'(ROUND)) >>> FRAC_W);
    end
  end

  for (genvar k = 0; k < NK; k++) begin : g_check
    a_rotation :
    assert property (@(posedge clk) 1'b1 |-> ##2 m2_a[k] == $past(
        ref_a[k], 2
    ) && m2_b[k] == $past(
        ref_b[k], 2
    ));

    // Each level distance saturates at 127
    a_metric_range :
    assert property (@(posedge clk) 1'b1 |-> ##4 metric[k] <= MET_W'(2 * 127));
  end

  a_metric_known :
  assert property (@(posedge clk) !$isunknown(u) |-> ##4 !$isunknown(metric));

  a_power_known :
  assert property (@(posedge clk) !$isunknown({v_re, v_im}) |-> ##4 !$isunknown({vv_re, vv_im}));
`endif

endmodule
