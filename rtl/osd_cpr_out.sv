// =============================================================================
// osd_cpr_out.sv : slip rule, decisions, references and output beat
// =============================================================================

module osd_cpr_out
  import osd_pkg::*;
  import osd_cpr_pkg::*;
  import osd_frame_pkg::HDR_X;
  import osd_frame_pkg::HDR_Y;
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
    input logic     [CFG.p-1:0][                           1:0][15:0] in_phi,
    input logic                                                       in_init,
    input logic     [CFG.p-1:0][                           1:0][11:0] in_cos,
    input logic     [CFG.p-1:0][                           1:0][11:0] in_sin,
    input osd_sym_t [      1:0][                           1:0]       in_pick_u,
    input osd_sym_t [      1:0][osd_cpr_trig_pkg::TRK_TAPS-1:0][ 1:0] in_pick_s,

    // Output beat ahead of the delay line, with its repair
    output cpr_beat_t                 out_beat,
    output logic                      out_swap,
    output logic      [1:0][1:0]      out_turn,
    output logic                      out_fresh,
    output logic      [1:0][1:0]      out_step,
    output logic      [1:0][1:0]      out_rep_q,
    output logic      [1:0][1:0]      out_rng_on,
    output logic      [1:0][1:0][4:0] out_rng_dist,

    // References and tracker operands
    output dd_ref_t                                             dd_ref,
    output osd_sym_t [1:0][                           1:0]      out_pick_u,
    output osd_sym_t [1:0][osd_cpr_trig_pkg::TRK_TAPS-1:0][1:0] out_pick_s
);

  // ---------------------------------------------------------------------------
  // Sizes and formats
  // ---------------------------------------------------------------------------
  localparam int unsigned P = CFG.p;
  localparam int unsigned LOGP = $clog2(P);
  localparam int unsigned TRIG_W = 12;
  localparam int unsigned DPROD_W = 24;
  localparam int unsigned PICK_W = (LOGP > 1) ? LOGP - 1 : 1;
  localparam int unsigned ANG_W = 16;
  localparam int unsigned OCT_SHIFT = ANG_W - 3;
  localparam int unsigned PERIOD = 32;
  localparam int unsigned PERIOD_W = 5;
  localparam int unsigned OFS_W = PERIOD_W + 1;
  localparam int unsigned NKIND = 4;
  localparam int unsigned KIND_UP1 = 0;
  localparam int unsigned KIND_UP3 = 1;
  localparam int unsigned KIND_DN1 = 2;
  localparam int unsigned KIND_DN3 = 3;

  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [DPROD_W-1:0] dprod_t;
  typedef logic signed [SYM_W-1:0] sym_v_t;
  typedef logic [ANG_W-1:0] ang_t;
  typedef logic signed [2:0] oct_t;
  typedef logic [OFS_W-1:0] ofs_t;
  typedef logic [PERIOD_W-1:0] dist_t;

  typedef struct packed {
    logic                          slip;
    logic                          repaired;
    logic                          swap;
    logic                          fresh;
    logic [1:0][1:0]               turn;
    logic [1:0][1:0]               step;
    logic [1:0][1:0]               rep_q;
    logic [1:0][1:0]               rng_on;
    logic [1:0][1:0][PERIOD_W-1:0] rng_dist;
  } repair_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic signed [SYM_W-1:0] sat_sym(input dprod_t v);
    if (v > dprod_t'((1 <<< (SYM_W - 1)) - 1)) return {1'b0, {(SYM_W - 1) {1'b1}}};
    if (v < -dprod_t'(1 <<< (SYM_W - 1))) return {1'b1, {(SYM_W - 1) {1'b0}}};
    return v[SYM_W-1:0];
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
  // Reference symbols
  // ---------------------------------------------------------------------------
  localparam int unsigned SYM0_W = BEAT_IDX_W + 3;

  logic                   r_valid;
  logic                   r_framed;
  logic                   r_restart;
  logic [SYM0_W-1:0]      r_sym0;
  logic                   r_ref;
  logic [       7:0]      r_pilot_idx;
  logic [       1:0][1:0] r_known;
  logic [       3:0]      r_need;

  assign r_valid   = in_valid;
  assign r_framed  = in_tag.framed;
  assign r_restart = !in_tag.framed || in_init;
  assign r_sym0    = SYM0_W'(in_tag.beat_idx) << LOGP;
  assign r_ref     = r_framed && (r_sym0[PERIOD_W-1:0] == '0);
  assign r_need    = (slip_pilots == '0) ? 4'd1 : slip_pilots;

  always_comb begin
    r_pilot_idx = '0;
    if (r_sym0 >= SYM0_W'(HDR_SYMBOLS))
      r_pilot_idx = 8'((r_sym0 - SYM0_W'(HDR_SYMBOLS)) >> PERIOD_W);
    for (int o = 0; o < 2; o++) begin
      if (r_sym0 < SYM0_W'(HDR_SYMBOLS)) begin
        r_known[o] = (o == 0) ? HDR_X[r_sym0[5:0]] : HDR_Y[r_sym0[5:0]];
      end else begin
        r_known[o] = (o == 0) ? PILOT_X[r_pilot_idx] : PILOT_Y[r_pilot_idx];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Crossing detection
  // ---------------------------------------------------------------------------
  // Octants are taken against the held reference phase and, for the lanes
  // after a reference, against the reference's own phase, because the rule
  // that picks between the two runs in the same cycle.
  logic [  1:0]                       slip_ok;
  ang_t [  1:0]                       slip_phase;
  oct_t [  1:0]                       slip_oct;
  ofs_t [  1:0][NKIND-1:0]            slip_log;
  oct_t [P-1:0][      1:0]            e_oct_held;
  oct_t [P-1:0][      1:0]            e_oct_own;
  logic [P-1:0][      1:0][NKIND-1:0] e_cross_held;
  logic [P-1:0][      1:0][NKIND-1:0] e_cross_own;
  ofs_t [P-1:0]                       e_ofs;
  logic [  1:0]                       e_neg;

  function automatic logic [NKIND-1:0] crossing(input oct_t prev, input oct_t cur);
    logic [NKIND-1:0] c;
    c[KIND_UP1] = (prev == 3'sd0) && (cur == 3'sd1);
    c[KIND_UP3] = (prev == 3'sd2) && (cur == 3'sd3);
    c[KIND_DN1] = (prev == -3'sd1) && (cur == -3'sd2);
    c[KIND_DN3] = (prev == -3'sd3) && (cur == -3'sd4);
    return c;
  endfunction

  always_comb begin
    for (int j = 0; j < P; j++) begin
      logic [PERIOD_W-1:0] rel;
      rel = r_sym0[PERIOD_W-1:0] + PERIOD_W'(j) - PERIOD_W'(1);
      e_ofs[j] = ofs_t'(rel) + ofs_t'(1);
      for (int m = 0; m < 2; m++) begin
        e_oct_held[j][m] = oct_t'((in_phi[j][m] - slip_phase[m]) >> OCT_SHIFT);
        e_oct_own[j][m]  = oct_t'((in_phi[j][m] - in_phi[0][m]) >> OCT_SHIFT);
      end
    end
    for (int m = 0; m < 2; m++) begin
      e_neg[m] = e_oct_held[0][m][2];
      for (int j = 0; j < P; j++) begin
        e_cross_held[j][m] = crossing((j == 0) ? slip_oct[m] : e_oct_held[j-1][m],
                                      e_oct_held[j][m]) & {NKIND{slip_ok[m]}};
        e_cross_own[j][m] = crossing((j == 0) ? 3'sd0 : e_oct_own[j-1][m], e_oct_own[j][m]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference rule
  // ---------------------------------------------------------------------------
  logic  [1:0][      1:0] slip_acc;
  logic  [1:0][      3:0] slip_cnt;
  logic  [1:0][      1:0] slip_err;
  logic  [1:0]            slip_pend;
  logic  [1:0][      1:0] slip_pdir;
  logic  [1:0][      1:0] s_err;
  logic  [1:0][      1:0] s_step;
  logic  [1:0]            s_rep;
  logic  [1:0][      1:0] s_rep_q;
  logic  [1:0][      1:0] s_rng_on;
  dist_t [1:0][      1:0] s_rng_dist;
  logic  [1:0]            s_agree;
  logic  [1:0][      3:0] s_cnt;
  logic  [1:0][      1:0] s_last;
  logic  [1:0]            s_pend;
  logic  [1:0][      1:0] s_pdir;
  ofs_t  [1:0][NKIND-1:0] s_log;
  oct_t  [1:0]            s_oct;
  logic                   r_rule;
  logic                   r_slip;
  logic                   r_repaired;

  assign r_rule = r_valid && r_ref && !r_restart;

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      logic o;
      osd_sym_t w;
      ofs_t [NKIND-1:0] period;
      logic [1:0] dir;
      logic [1:0] towards;
      ofs_t first;
      ofs_t second;
      logic confirmed;
      logic [3:0] count;
      o = 1'(m) ^ sync_swap;
      w = quad_rot(in_z[0][m], slip_acc[m] + sync_quad[m]);
      s_err[m] = CODE_TO_TURN[{w.re[SYM_W-1], w.im[SYM_W-1]}] - CODE_TO_TURN[r_known[o]];
      dir = (!slip_ok[m] || e_neg[m]) ? 2'd1 : 2'd3;

      // log of the period that ends with lane 0
      period = slip_log[m];
      for (int k = 0; k < NKIND; k++) begin
        if (e_cross_held[0][m][k]) period[k] = ofs_t'(PERIOD);
      end

      // crossings in the direction of the error
      towards       = (s_err[m] == 2'd1 || (s_err[m] == 2'd2 && dir == 2'd1)) ? 2'd1 : 2'd3;
      first         = (towards == 2'd1) ? period[KIND_DN1] : period[KIND_UP1];
      second        = (towards == 2'd1) ? period[KIND_DN3] : period[KIND_UP3];
      confirmed     = (first != '0) && ((s_err[m] != 2'd2) || (second != '0));

      s_step[m]     = '0;
      s_rep[m]      = 1'b0;
      s_rep_q[m]    = '0;
      s_rng_on[m]   = '0;
      s_rng_dist[m] = '0;
      s_cnt[m]      = '0;
      s_last[m]     = '0;
      s_pend[m]     = 1'b0;
      s_pdir[m]     = '0;
      count         = '0;
      if (slip_pend[m]) begin
        s_step[m] = (s_err[m] == slip_pdir[m]) ? slip_pdir[m] : 2'd0;
      end else if (s_err[m] == 2'd0) begin
        s_step[m] = '0;
      end else if (confirmed) begin
        s_step[m]     = s_err[m];
        s_rep[m]      = 1'b1;
        s_rep_q[m]    = towards;
        s_rng_on[m]   = {s_err[m] == 2'd2, 1'b1};
        s_rng_dist[m] = {dist_t'(ofs_t'(PERIOD) - second), dist_t'(ofs_t'(PERIOD) - first)};
      end else begin
        count = (s_err[m] == slip_err[m]) ? ((slip_cnt[m] == 4'd15) ? 4'd15 : slip_cnt[m] + 4'd1)
                                          : 4'd1;
        if (count >= r_need) begin
          s_step[m] = (s_err[m] == 2'd2) ? dir : s_err[m];
          s_pend[m] = (s_err[m] == 2'd2);
          s_pdir[m] = (s_err[m] == 2'd2) ? dir : 2'd0;
        end else begin
          s_cnt[m]  = count;
          s_last[m] = s_err[m];
        end
      end
      s_agree[m] = (s_err[m] == s_step[m]);

      // log of the next period, lanes 1 to P - 1
      for (int k = 0; k < NKIND; k++) s_log[m][k] = '0;
      for (int j = 1; j < P; j++) begin
        for (int k = 0; k < NKIND; k++) begin
          if (s_agree[m] ? e_cross_own[j][m][k] : e_cross_held[j][m][k]) s_log[m][k] = e_ofs[j];
        end
      end
      s_oct[m] = s_agree[m] ? e_oct_own[P-1][m] : e_oct_held[P-1][m];
    end
    r_slip     = r_rule && ((s_step[0] != '0) || (s_step[1] != '0));
    r_repaired = r_rule && (s_rep[0] || s_rep[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_acc   <= '0;
      slip_cnt   <= '0;
      slip_err   <= '0;
      slip_pend  <= '0;
      slip_pdir  <= '0;
      slip_ok    <= '0;
      slip_phase <= '0;
      slip_oct   <= '0;
      slip_log   <= '0;
    end else if (ctl.clear || ctl.cma_entry) begin
      slip_acc   <= '0;
      slip_cnt   <= '0;
      slip_err   <= '0;
      slip_pend  <= '0;
      slip_pdir  <= '0;
      slip_ok    <= '0;
      slip_phase <= '0;
      slip_oct   <= '0;
      slip_log   <= '0;
    end else if (r_valid && r_restart) begin
      slip_cnt  <= '0;
      slip_err  <= '0;
      slip_pend <= '0;
      slip_pdir <= '0;
      slip_ok   <= '0;
      slip_oct  <= '0;
      slip_log  <= '0;
    end else if (r_rule) begin
      for (int m = 0; m < 2; m++) begin
        slip_acc[m]  <= slip_acc[m] + s_step[m];
        slip_cnt[m]  <= s_cnt[m];
        slip_err[m]  <= s_last[m];
        slip_pend[m] <= s_pend[m];
        slip_pdir[m] <= s_pdir[m];
        slip_log[m]  <= s_log[m];
        slip_oct[m]  <= s_oct[m];
        if (s_agree[m]) begin
          slip_ok[m]    <= 1'b1;
          slip_phase[m] <= in_phi[0][m];
        end
      end
    end else if (r_valid) begin
      for (int m = 0; m < 2; m++) begin
        for (int j = 0; j < P; j++) begin
          for (int k = 0; k < NKIND; k++) begin
            if (e_cross_held[j][m][k]) slip_log[m][k] <= e_ofs[j];
          end
        end
        slip_oct[m] <= e_oct_held[P-1][m];
      end
    end
  end

  // First beat with the turns of a reset
  logic slip_fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_fresh <= 1'b1;
    end else if (ctl.clear || ctl.cma_entry) begin
      slip_fresh <= 1'b1;
    end else if (r_valid) begin
      slip_fresh <= 1'b0;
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
  repair_t                           r1_cmd;
  osd_sym_t [     P-1:0][2-1:0]      r2_out;
  logic     [     P-1:0][  1:0][1:0] r2_quad;
  repair_t                           r2_cmd;

  assign r_pick0 = (P > 2) ? PICK_W'(in_tag.beat_idx) : '0;

  always_comb begin
    for (int m = 0; m < 2; m++) r_turn[m] = r_framed ? slip_acc[m] : 2'd0;
  end

  always_ff @(posedge clk) begin
    r1_cmd <= '{
        slip: r_slip,
        repaired: r_repaired,
        swap: sync_swap,
        fresh: slip_fresh,
        turn: r_turn,
        step: r_rule ? s_step : '0,
        rep_q: s_rep_q,
        rng_on: r_rule ? s_rng_on : '0,
        rng_dist: s_rng_dist
    };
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
    r2_cmd  <= r1_cmd;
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
  repair_t                    o_cmd;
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
    o_cmd  <= r2_cmd;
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
    out_beat               = '0;
    out_beat.valid         = o_valid;
    out_beat.tag           = o_tag;
    out_beat.slip          = o_cmd.slip;
    out_beat.slip_repaired = o_cmd.repaired;
    for (int j = 0; j < P; j++) begin
      out_beat.x[j]      = o_sym[j][0];
      out_beat.y[j]      = o_sym[j][1];
      out_beat.quad_x[j] = o_quad[j][0];
      out_beat.quad_y[j] = o_quad[j][1];
    end
  end

  assign out_swap     = o_cmd.swap;
  assign out_turn     = o_cmd.turn;
  assign out_fresh    = o_cmd.fresh;
  assign out_step     = o_cmd.step;
  assign out_rep_q    = o_cmd.rep_q;
  assign out_rng_on   = o_cmd.rng_on;
  assign out_rng_dist = o_cmd.rng_dist;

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
    (out_beat.valid == dd_ref.valid) && (!out_beat.valid || out_beat.tag == dd_ref.tag));

  a_clear_flush :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.clear |=> !out_beat.valid);

  a_slip_at_reference :
  assert property (@(posedge clk) disable iff (!rst_n) r_slip |-> (r_ref && r_framed));

  a_slip_quarter_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_rule |-> ((s_rep[0] || s_step[0] != 2'd2) && (s_rep[1] || s_step[1] != 2'd2)));

  a_repair_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_rule |-> ((!s_rep[0] || s_agree[0]) && (!s_rep[1] || s_agree[1])));

  a_slip_off_unframed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (r_valid && !r_framed && !ctl.clear && !ctl.cma_entry) |=> $stable(
      slip_acc
  ));
`endif

endmodule
