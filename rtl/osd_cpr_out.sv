// =============================================================================
// osd_cpr_out.sv : slip rule, decisions, references and output beat
// =============================================================================

module osd_cpr_out
  import osd_pkg::*;
  import osd_frame_pkg::PILOT_X;
  import osd_frame_pkg::PILOT_Y;
#(
    parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
    parameter type      cpr_beat_t = logic,
    parameter type      dd_ref_t   = logic
) (
    input logic clk,
    input logic rst_n,
    // Only clear and cma_entry of the control word are read
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_ctx_ctl_t ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    // The frame position fields of sync belong to osd_tr
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_sync_t sync,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [3:0] slip_pilots,

    // Derotated beat
    input logic                                                       in_valid,
    input osd_tag_t                                                   in_tag,
    input logic                                                       in_mod16,
    input osd_sym_t [CFG.p-1:0][                           1:0]       in_z,
    input logic     [CFG.p-1:0][                           1:0][11:0] in_cos,
    input logic     [CFG.p-1:0][                           1:0][11:0] in_sin,
    input osd_sym_t [      1:0][                           1:0]       in_pick_u,
    input osd_sym_t [      1:0][osd_cpr_trig_pkg::TRK_TAPS-1:0][ 1:0] in_pick_s,

    // Output beat, references and tracker operands
    output cpr_beat_t                                            cpr_beat,
    output dd_ref_t                                              dd_ref,
    output osd_sym_t  [1:0][                           1:0]      out_pick_u,
    output osd_sym_t  [1:0][osd_cpr_trig_pkg::TRK_TAPS-1:0][1:0] out_pick_s
);

  // ---------------------------------------------------------------------------
  // Sizes and formats
  // ---------------------------------------------------------------------------
  localparam int unsigned P = CFG.p;
  localparam int unsigned LOGP = $clog2(P);
  localparam int unsigned TRIG_W = 12;
  localparam int unsigned DPROD_W = 24;
  localparam int unsigned PICK_W = (LOGP > 1) ? LOGP - 1 : 1;

  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [DPROD_W-1:0] dprod_t;
  typedef logic signed [SYM_W-1:0] sym_v_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic signed [SYM_W-1:0] sat_sym(input dprod_t v);
    if (v > dprod_t'((1 <<< (SYM_W - 1)) - 1)) return {1'b0, {(SYM_W - 1) {1'b1}}};
    if (v < -dprod_t'(1 <<< (SYM_W - 1))) return {1'b1, {(SYM_W - 1) {1'b0}}};
    return v[SYM_W-1:0];
  endfunction

  function automatic logic signed [SYM_W-1:0] neg_sym(input logic signed [SYM_W-1:0] v);
    if (v == {1'b1, {(SYM_W - 1) {1'b0}}}) return {1'b0, {(SYM_W - 1) {1'b1}}};
    return -v;
  endfunction

  function automatic osd_sym_t quad_rot(input osd_sym_t z, input logic [1:0] q);
    osd_sym_t r;
    unique case (q)
      2'd0: r = z;
      2'd1: r = '{re: z.im, im: neg_sym(z.re)};
      2'd2: r = '{re: neg_sym(z.re), im: neg_sym(z.im)};
      default: r = '{re: neg_sym(z.im), im: z.re};
    endcase
    return r;
  endfunction

  function automatic logic signed [SYM_W-1:0] decide(input sym_v_t a, input logic mod16);
    if (!mod16) return a[SYM_W-1] ? -sym_v_t'(384) : sym_v_t'(384);
    if (a >= sym_v_t'(256)) return sym_v_t'(384);
    if (a >= sym_v_t'(0)) return sym_v_t'(128);
    if (a >= -sym_v_t'(256)) return -sym_v_t'(128);
    return -sym_v_t'(384);
  endfunction

  // ---------------------------------------------------------------------------
  // Beat fields carried to the output
  // ---------------------------------------------------------------------------
  logic                                                r1_valid;
  logic                                                r2_valid;
  osd_tag_t                                            r1_tag;
  osd_tag_t                                            r2_tag;
  osd_sym_t [1:0][                           1:0]      r1_pick_u;
  osd_sym_t [1:0][osd_cpr_trig_pkg::TRK_TAPS-1:0][1:0] r1_pick_s;
  osd_sym_t [1:0][                           1:0]      r2_pick_u;
  osd_sym_t [1:0][osd_cpr_trig_pkg::TRK_TAPS-1:0][1:0] r2_pick_s;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
    end else if (ctl.clear) begin
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
    end else begin
      r1_valid <= in_valid;
      r2_valid <= r1_valid;
    end
  end

  always_ff @(posedge clk) begin
    r1_tag    <= in_tag;
    r2_tag    <= r1_tag;
    r1_pick_u <= in_pick_u;
    r1_pick_s <= in_pick_s;
    r2_pick_u <= r1_pick_u;
    r2_pick_s <= r1_pick_s;
  end

  // ---------------------------------------------------------------------------
  // Frame sync latch
  // ---------------------------------------------------------------------------
  logic       sync_swap;
  logic [1:0] sync_quad [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_swap <= 1'b0;
      sync_quad <= '{default: '0};
    end else if (ctl.clear || ctl.cma_entry) begin
      sync_swap <= 1'b0;
      sync_quad <= '{default: '0};
    end else if (sync.valid) begin
      sync_swap    <= sync.swap;
      sync_quad[0] <= sync.quad_x;
      sync_quad[1] <= sync.quad_y;
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot slip check
  // ---------------------------------------------------------------------------
  localparam int unsigned SYM0_W = BEAT_IDX_W + 3;
  localparam logic [1:0] CODE_TO_TURN[4] = '{2'd0, 2'd3, 2'd1, 2'd2};

  logic                   r_valid;
  logic                   r_framed;
  logic [SYM0_W-1:0]      r_sym0;
  logic                   r_pilot;
  logic [       7:0]      r_pilot_idx;
  logic [       3:0]      r_need;
  logic [       1:0][1:0] slip_acc;
  logic [       1:0][3:0] slip_cnt;
  logic [       1:0][1:0] slip_err;
  logic [       1:0]      slip_pend;
  logic [       1:0][1:0] s_err;
  logic [       1:0][1:0] s_step;
  logic [       1:0][3:0] s_cnt;
  logic [       1:0][1:0] s_last;
  logic [     2-1:0]      s_pend;
  logic [       1:0][1:0] slip_new;
  logic                   r_slip;

  assign r_valid     = in_valid;
  assign r_framed    = in_tag.framed;
  assign r_sym0      = SYM0_W'(in_tag.beat_idx) << LOGP;
  assign r_pilot     = r_framed && (r_sym0[4:0] == '0) && (r_sym0 >= SYM0_W'(HDR_SYMBOLS));
  assign r_pilot_idx = 8'((r_sym0 - SYM0_W'(HDR_SYMBOLS)) >> 5);
  assign r_need      = (slip_pilots == '0) ? 4'd1 : slip_pilots;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      logic           m;
      osd_sym_t       w;
      logic     [1:0] pilot_turn;
      logic     [1:0] seen_turn;
      logic     [3:0] count;
      m = 1'(o) ^ sync_swap;
      count = '0;
      w = quad_rot(in_z[0][m], slip_acc[m] + sync_quad[m]);
      seen_turn = CODE_TO_TURN[{w.re[SYM_W-1], w.im[SYM_W-1]}];
      pilot_turn = CODE_TO_TURN[(o==0)?PILOT_X[r_pilot_idx] : PILOT_Y[r_pilot_idx]];
      s_err[o] = seen_turn - pilot_turn;
      s_step[o] = '0;
      s_cnt[o] = slip_cnt[o];
      s_last[o] = slip_err[o];
      s_pend[o] = slip_pend[o];
      if (slip_pend[o]) begin
        s_step[o] = (s_err[o] == 2'd1) ? 2'd1 : 2'd0;
        s_cnt[o]  = '0;
        s_last[o] = '0;
        s_pend[o] = 1'b0;
      end else if (s_err[o] == 2'd0) begin
        s_cnt[o]  = '0;
        s_last[o] = '0;
      end else begin
        count = (s_err[o] == slip_err[o]) ? ((slip_cnt[o] == 4'd15) ? 4'd15 : slip_cnt[o] + 4'd1)
                                          : 4'd1;
        if (count >= r_need) begin
          s_step[o] = (s_err[o] == 2'd3) ? 2'd3 : 2'd1;
          s_cnt[o]  = '0;
          s_last[o] = '0;
          s_pend[o] = (s_err[o] == 2'd2);
        end else begin
          s_cnt[o]  = count;
          s_last[o] = s_err[o];
        end
      end
    end
  end

  always_comb begin
    slip_new = slip_acc;
    if (r_valid && r_pilot) begin
      slip_new[0] = slip_acc[0] + s_step[sync_swap];
      slip_new[1] = slip_acc[1] + s_step[!sync_swap];
    end
    r_slip = r_valid && r_pilot && ((s_step[0] != '0) || (s_step[1] != '0));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_acc  <= '0;
      slip_cnt  <= '0;
      slip_err  <= '0;
      slip_pend <= '0;
    end else if (ctl.clear || ctl.cma_entry) begin
      slip_acc  <= '0;
      slip_cnt  <= '0;
      slip_err  <= '0;
      slip_pend <= '0;
    end else if (r_valid && r_pilot) begin
      slip_acc  <= slip_new;
      slip_cnt  <= s_cnt;
      slip_err  <= s_last;
      slip_pend <= s_pend;
    end
  end

  // ---------------------------------------------------------------------------
  // Decisions, quadrant offset and swap
  // ---------------------------------------------------------------------------
  logic     [PICK_W-1:0]             r_pick0;
  logic     [       1:0][  1:0]      r_turn;
  osd_sym_t [     2-1:0][2-1:0]      r1_dec;
  trig_t    [     2-1:0][2-1:0]      r1_cos;
  trig_t    [     2-1:0][2-1:0]      r1_sin;
  osd_sym_t [     P-1:0][2-1:0]      r1_out;
  logic     [     P-1:0][  1:0][1:0] r1_quad;
  logic                              r1_slip;
  osd_sym_t [     P-1:0][2-1:0]      r2_out;
  logic     [     P-1:0][  1:0][1:0] r2_quad;
  logic                              r2_slip;

  assign r_pick0 = (P > 2) ? PICK_W'(in_tag.beat_idx) : '0;

  always_comb begin
    for (int m = 0; m < 2; m++) r_turn[m] = r_framed ? slip_new[m] : 2'd0;
  end

  always_ff @(posedge clk) begin
    r1_slip <= r_slip;
    for (int i = 0; i < 2; i++) begin
      for (int p = 0; p < 2; p++) begin
        osd_sym_t z;
        osd_sym_t d;
        z = quad_rot(in_z[int'(r_pick0)+i*(P/2)][p], r_turn[p]);
        d.re = decide(z.re, in_mod16);
        d.im = decide(z.im, in_mod16);
        r1_dec[i][p] <= quad_rot(d, 2'd0 - r_turn[p]);
        r1_cos[i][p] <= in_cos[int'(r_pick0)+i*(P/2)][p];
        r1_sin[i][p] <= in_sin[int'(r_pick0)+i*(P/2)][p];
      end
    end
    for (int j = 0; j < P; j++) begin
      osd_sym_t [2-1:0] o;
      for (int p = 0; p < 2; p++) begin
        osd_sym_t z;
        z = quad_rot(in_z[j][p], r_turn[p]);
        r1_quad[j][p] <= {z.re[SYM_W-1], z.im[SYM_W-1]};
        o[p] = r_framed ? quad_rot(in_z[j][p], r_turn[p] + sync_quad[p]) : in_z[j][p];
      end
      if (r_framed && sync_swap) begin
        r1_out[j][0] <= o[1];
        r1_out[j][1] <= o[0];
      end else begin
        r1_out[j][0] <= o[0];
        r1_out[j][1] <= o[1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference products
  // ---------------------------------------------------------------------------
  dprod_t [2-1:0][2-1:0] r2_dc_re;
  dprod_t [2-1:0][2-1:0] r2_ds_im;
  dprod_t [2-1:0][2-1:0] r2_dc_im;
  dprod_t [2-1:0][2-1:0] r2_ds_re;

  always_ff @(posedge clk) begin
    r2_out  <= r1_out;
    r2_quad <= r1_quad;
    r2_slip <= r1_slip;
    for (int i = 0; i < 2; i++) begin
      for (int p = 0; p < 2; p++) begin
        r2_dc_re[i][p] <= dprod_t'(r1_dec[i][p].re) * dprod_t'(r1_cos[i][p]);
        r2_ds_im[i][p] <= dprod_t'(r1_dec[i][p].im) * dprod_t'(r1_sin[i][p]);
        r2_dc_im[i][p] <= dprod_t'(r1_dec[i][p].im) * dprod_t'(r1_cos[i][p]);
        r2_ds_re[i][p] <= dprod_t'(r1_dec[i][p].re) * dprod_t'(r1_sin[i][p]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------
  logic                       o_valid;
  osd_tag_t                   o_tag;
  logic                       o_slip;
  osd_sym_t [P-1:0][1:0]      o_sym;
  logic     [P-1:0][1:0][1:0] o_quad;
  osd_sym_t [  1:0][1:0]      o_ref;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= r2_valid && !ctl.clear;
    end
  end

  always_ff @(posedge clk) begin
    o_tag  <= r2_tag;
    o_slip <= r2_slip;
    o_sym  <= r2_out;
    o_quad <= r2_quad;
    for (int i = 0; i < 2; i++) begin
      for (int p = 0; p < 2; p++) begin
        o_ref[i][p].re <= sat_sym((r2_dc_re[i][p] - r2_ds_im[i][p] + dprod_t'(512)) >>> 10);
        o_ref[i][p].im <= sat_sym((r2_dc_im[i][p] + r2_ds_re[i][p] + dprod_t'(512)) >>> 10);
      end
    end
    out_pick_u <= r2_pick_u;
    out_pick_s <= r2_pick_s;
  end

  // Both output structs are assembled from the registers above in one block
  // each, so every field has a single driver.
  always_comb begin
    cpr_beat       = '0;
    cpr_beat.valid = o_valid;
    cpr_beat.tag   = o_tag;
    cpr_beat.slip  = o_slip;
    for (int j = 0; j < P; j++) begin
      cpr_beat.x[j]      = o_sym[j][0];
      cpr_beat.y[j]      = o_sym[j][1];
      cpr_beat.quad_x[j] = o_quad[j][0];
      cpr_beat.quad_y[j] = o_quad[j][1];
    end
  end

  always_comb begin
    dd_ref         = '0;
    dd_ref.valid   = o_valid;
    dd_ref.tag     = o_tag;
    dd_ref.ref_rot = o_ref;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_out_dd_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cpr_beat.valid == dd_ref.valid) && (!cpr_beat.valid || cpr_beat.tag == dd_ref.tag));

  a_clear_flush :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.clear |=> !cpr_beat.valid);

  a_slip_at_pilot :
  assert property (@(posedge clk) disable iff (!rst_n) r_slip |-> (r_pilot && r_framed));

  a_slip_quarter :
  assert property (@(posedge clk) disable iff (!rst_n)
    (r_valid && r_pilot) |-> (s_step[0] != 2'd2 && s_step[1] != 2'd2));

  a_slip_off_unframed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (r_valid && !r_framed) |-> (slip_new[0] == slip_acc[0] && slip_new[1] == slip_acc[1]));
`endif

endmodule
