// =============================================================================
// osd_cpr_phase.sv : phase estimate, unwrap and derotation
// =============================================================================

module osd_cpr_phase
  import osd_pkg::*;
  import osd_cpr_trig_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    input logic               clk,
    input logic               rst_n,
    // Only state, clear and cma_entry of the control word are read
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_ctx_ctl_t       ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [4:0] ft_gain,

    // Window sums of the leaving beat
    input logic                                            in_valid,
    input osd_tag_t                                        in_tag,
    input logic                                            in_mod16,
    input osd_sym_t [CFG.p-1:0][       2-1:0]              in_u,
    input osd_sym_t [    2-1:0][       2-1:0]              in_pick_u,
    input osd_sym_t [    2-1:0][TRK_TAPS-1:0][2-1:0]       in_pick_s,
    input logic     [CFG.p-1:0][         1:0][ 15:0][12:0] in_bps,
    input logic     [CFG.p-1:0][         1:0][ 21:0]       in_vv_re,
    input logic     [CFG.p-1:0][         1:0][ 21:0]       in_vv_im,
    input logic     [CFG.p-1:0][         1:0][ 21:0]       in_vv_nre,
    input logic     [CFG.p-1:0][         1:0][ 21:0]       in_vv_nim,

    // Derotated beat
    output logic                                        out_valid,
    output osd_tag_t                                    out_tag,
    output logic                                        out_mod16,
    output osd_sym_t    [CFG.p-1:0][         1:0]       out_z,
    output logic        [CFG.p-1:0][         1:0][15:0] out_phi,
    output logic                                        out_init,
    output logic        [CFG.p-1:0][         1:0][11:0] out_cos,
    output logic        [CFG.p-1:0][         1:0][11:0] out_sin,
    output osd_sym_t    [      1:0][         1:0]       out_pick_u,
    output osd_sym_t    [      1:0][TRK_TAPS-1:0][ 1:0] out_pick_s,
    output logic signed [NCO_W-1:0]                     ft_word
);

  // ---------------------------------------------------------------------------
  // Sizes and formats
  // ---------------------------------------------------------------------------
  localparam int unsigned P = CFG.p;
  localparam int unsigned LOGP = $clog2(P);
  localparam int unsigned KB_W = 4;
  localparam int unsigned CB_W = 13;
  localparam int unsigned CR_W = 24;
  localparam int unsigned ANG_W = 16;
  localparam int unsigned PSI_W = 14;
  localparam int unsigned DSUM_W = PSI_W + 3;
  localparam int unsigned TRIG_W = 12;
  localparam int unsigned DPROD_W = 24;
  localparam int unsigned FT_W = NCO_W;
  localparam int unsigned CSTAGES = CORDIC_ITER / 2;

  typedef logic signed [CR_W-1:0] cr_t;
  typedef logic [ANG_W-1:0] ang_t;
  typedef logic [PSI_W-1:0] psi_t;
  typedef logic signed [DSUM_W-1:0] dsum_t;
  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [DPROD_W-1:0] dprod_t;
  typedef logic signed [FT_W-1:0] ft_t;
  typedef logic signed [SYM_W-1:0] sym_v_t;

  typedef struct packed {
    logic [CB_W-1:0] sum;
    logic [KB_W-1:0] idx;
  } cand_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic cand_t cand_min(input cand_t a, input cand_t b);
    return (b.sum < a.sum) ? b : a;
  endfunction

  function automatic logic signed [SYM_W-1:0] sat_sym(input dprod_t v);
    if (v > dprod_t'((1 <<< (SYM_W - 1)) - 1)) return {1'b0, {(SYM_W - 1) {1'b1}}};
    if (v < -dprod_t'(1 <<< (SYM_W - 1))) return {1'b1, {(SYM_W - 1) {1'b0}}};
    return v[SYM_W-1:0];
  endfunction

  function automatic ft_t sat_ft(input ft_t a, input ft_t b);
    logic signed [FT_W:0] sum;
    sum = {a[FT_W-1], a} + {b[FT_W-1], b};
    if (sum[FT_W] != sum[FT_W-1]) return {sum[FT_W], {(FT_W - 1) {!sum[FT_W]}}};
    return sum[FT_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Beat fields carried through the estimate
  // ---------------------------------------------------------------------------
  typedef struct packed {
    osd_tag_t tag;
    logic     mod16;
  } beat_info_t;

  localparam int unsigned NCARRY = 10;

  logic                                                cv      [NCARRY];
  beat_info_t [NCARRY-1:0]                             cinfo;
  osd_sym_t   [NCARRY-1:0][P-1:0][       2-1:0]        cu;
  osd_sym_t   [NCARRY-1:0][2-1:0][       2-1:0]        cpick_u;
  osd_sym_t   [NCARRY-1:0][2-1:0][TRK_TAPS-1:0][2-1:0] cpick_s;

  // cv[s] and the carried fields hold the beat of stage 12 + s
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv <= '{default: 1'b0};
    end else if (ctl.clear) begin
      cv <= '{default: 1'b0};
    end else begin
      cv[0] <= in_valid;
      for (int s = 1; s < NCARRY; s++) cv[s] <= cv[s-1];
    end
  end

  always_ff @(posedge clk) begin
    cinfo[0]   <= '{tag: in_tag, mod16: in_mod16};
    cu[0]      <= in_u;
    cpick_u[0] <= in_pick_u;
    cpick_s[0] <= in_pick_s;
    for (int s = 1; s < NCARRY; s++) begin
      cinfo[s]   <= cinfo[s-1];
      cu[s]      <= cu[s-1];
      cpick_u[s] <= cpick_u[s-1];
      cpick_s[s] <= cpick_s[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Blind phase search minimum
  // ---------------------------------------------------------------------------
  cand_t [      P-1:0][2-1:0][   4-1:0]           a1_cand;
  logic  [      P-1:0][  1:0][KB_W-1:0]           a2_best;
  logic  [CSTAGES-3:0][P-1:0][     1:0][KB_W-1:0] a_best;

  always_ff @(posedge clk) begin
    for (int j = 0; j < P; j++) begin
      for (int p = 0; p < 2; p++) begin
        for (int g = 0; g < 4; g++) begin
          cand_t c0, c1, c2, c3;
          c0 = '{sum: in_bps[j][p][4*g], idx: KB_W'(4 * g)};
          c1 = '{sum: in_bps[j][p][4*g+1], idx: KB_W'(4 * g + 1)};
          c2 = '{sum: in_bps[j][p][4*g+2], idx: KB_W'(4 * g + 2)};
          c3 = '{sum: in_bps[j][p][4*g+3], idx: KB_W'(4 * g + 3)};
          a1_cand[j][p][g] <= cand_min(cand_min(c0, c1), cand_min(c2, c3));
        end
        a2_best[j][p] <= cand_min(
            cand_min(
                a1_cand[j][p][0], a1_cand[j][p][1]
            ),
            cand_min(
                a1_cand[j][p][2], a1_cand[j][p][3]
            )
        ).idx;
      end
    end
    a_best[0] <= a2_best;
    for (int s = 1; s < CSTAGES - 2; s++) a_best[s] <= a_best[s-1];
  end

  // ---------------------------------------------------------------------------
  // Fourth-power angle, vectoring CORDIC, two iterations per stage
  // ---------------------------------------------------------------------------
  cr_t  [CSTAGES-1:0][P-1:0][2-1:0] cx;
  cr_t  [CSTAGES-1:0][P-1:0][2-1:0] cy;
  ang_t [CSTAGES-1:0][P-1:0][2-1:0] cz;

  always_ff @(posedge clk) begin
    for (int j = 0; j < P; j++) begin
      for (int p = 0; p < 2; p++) begin
        for (int s = 0; s < CSTAGES; s++) begin
          cr_t x, y, xn;
          ang_t z;
          if (s == 0) begin
            if ($signed(in_vv_re[j][p]) > 0) begin
              x = cr_t'($signed(in_vv_re[j][p]));
              y = cr_t'($signed(in_vv_im[j][p]));
              z = ang_t'(1 << (ANG_W - 1));
            end else begin
              x = cr_t'($signed(in_vv_nre[j][p]));
              y = cr_t'($signed(in_vv_nim[j][p]));
              z = '0;
            end
          end else begin
            x = cx[s-1][j][p];
            y = cy[s-1][j][p];
            z = cz[s-1][j][p];
          end
          for (int i = 2 * s; i < 2 * s + 2; i++) begin
            logic upper;
            upper = !y[CR_W-1];
            xn = upper ? x + (y >>> i) : x - (y >>> i);
            y = upper ? y - (x >>> i) : y + (x >>> i);
            x = xn;
            z = upper ? z + ang_t'(CORDIC_ATAN[i]) : z - ang_t'(CORDIC_ATAN[i]);
          end
          cx[s][j][p] <= x;
          cy[s][j][p] <= y;
          cz[s][j][p] <= z;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unwrap steps and first prefix level
  // ---------------------------------------------------------------------------
  localparam int unsigned SU1 = 5;
  localparam int unsigned LEV1 = (LOGP < 1) ? LOGP : 1;
  localparam int unsigned TIE_W = $clog2(2 * P + 1);
  localparam psi_t TIE_STEP = psi_t'(1 << (PSI_W - 1));

  psi_t                 psi_last     [2];
  ang_t                 phi_last     [2];
  logic                 init_pending;
  logic                 unwrap_reset;
  psi_t  [P-1:0][2-1:0] u_psi;
  dsum_t [P-1:0][2-1:0] u_dsum;
  logic  [P-1:0][2-1:0] u_tie;
  dsum_t [P-1:0][2-1:0] u1_dsum;
  logic  [P-1:0][2-1:0] u1_tie;
  psi_t  [2-1:0]        u1_psi0;
  logic                 u1_init;

  assign unwrap_reset = ctl.clear || ctl.cma_entry;

  always_comb begin
    for (int j = 0; j < P; j++) begin
      for (int p = 0; p < 2; p++) begin
        u_psi[j][p] = cinfo[SU1-1].mod16 ? psi_t'({a_best[CSTAGES-3][j][p], 10'd0})
                                         : psi_t'(cz[CSTAGES-1][j][p] >> 2);
      end
    end
    for (int p = 0; p < 2; p++) begin
      u_dsum[0][p] = init_pending ? '0 : dsum_t'($signed(psi_t'(u_psi[0][p] - psi_last[p])));
      u_tie[0][p]  = !init_pending && (psi_t'(u_psi[0][p] - psi_last[p]) == TIE_STEP);
      for (int j = 1; j < P; j++) begin
        u_dsum[j][p] = dsum_t'($signed(psi_t'(u_psi[j][p] - u_psi[j-1][p])));
        u_tie[j][p]  = psi_t'(u_psi[j][p] - u_psi[j-1][p]) == TIE_STEP;
      end
    end
    for (int l = 0; l < LEV1; l++) begin
      for (int j = P - 1; j >= (1 << l); j--) begin
        for (int p = 0; p < 2; p++) u_dsum[j][p] = u_dsum[j][p] + u_dsum[j-(1<<l)][p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psi_last     <= '{default: '0};
      init_pending <= 1'b1;
    end else if (ctl.clear) begin
      psi_last     <= '{default: '0};
      init_pending <= 1'b1;
    end else begin
      if (cv[SU1-1]) begin
        for (int p = 0; p < 2; p++) psi_last[p] <= u_psi[P-1][p];
        init_pending <= 1'b0;
      end
      if (unwrap_reset) init_pending <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    u1_dsum <= u_dsum;
    u1_tie  <= u_tie;
    u1_init <= init_pending;
    for (int p = 0; p < 2; p++) u1_psi0[p] <= u_psi[0][p];
  end

  // ---------------------------------------------------------------------------
  // Remaining prefix levels
  // ---------------------------------------------------------------------------
  dsum_t [P-1:0][2-1:0] u2_dsum;
  logic [TIE_W-1:0] u2_ties;
  psi_t [2-1:0] u2_psi0;
  logic u2_init;

  always_ff @(posedge clk) begin
    dsum_t [P-1:0][2-1:0] acc;
    logic [TIE_W-1:0] ties;
    acc = u1_dsum;
    for (int l = LEV1; l < LOGP; l++) begin
      for (int j = P - 1; j >= (1 << l); j--) begin
        for (int p = 0; p < 2; p++) acc[j][p] = acc[j][p] + acc[j-(1<<l)][p];
      end
    end
    ties = '0;
    for (int j = 0; j < P; j++) begin
      for (int p = 0; p < 2; p++) ties = ties + TIE_W'(u1_tie[j][p]);
    end
    u2_dsum <= acc;
    u2_ties <= ties;
    u2_psi0 <= u1_psi0;
    u2_init <= u1_init;
  end

  // ---------------------------------------------------------------------------
  // Unwrapped phase and trigonometric lookup
  // ---------------------------------------------------------------------------
  localparam int unsigned SU3 = 7;

  ang_t [2-1:0] u_base;
  ang_t [P-1:0][2-1:0] u_phi;
  ang_t [P-1:0][2-1:0] u3_phi;
  logic u3_init;
  trig_t [P-1:0][2-1:0] u3_cos;
  trig_t [P-1:0][2-1:0] u3_sin;
  dsum_t u3_total;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      u_base[p] = u2_init ? ang_t'(u2_psi0[p]) : phi_last[p];
      for (int j = 0; j < P; j++) u_phi[j][p] = u_base[p] + ang_t'(u2_dsum[j][p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phi_last <= '{default: '0};
    end else if (ctl.clear) begin
      phi_last <= '{default: '0};
    end else if (cv[SU3-1]) begin
      for (int p = 0; p < 2; p++) phi_last[p] <= u_phi[P-1][p];
    end
  end

  always_ff @(posedge clk) begin
    u3_phi   <= u_phi;
    u3_init  <= u2_init;
    // Every tie entered the sums as -2^13, so adding 2^13 per tie leaves it out of T
    u3_total <= u2_dsum[P-1][0] + u2_dsum[P-1][1] + (dsum_t'(u2_ties) <<< (PSI_W - 1));
    for (int j = 0; j < P; j++) begin
      for (int p = 0; p < 2; p++) begin
        logic [9:0] idx;
        idx = u_phi[j][p][ANG_W-1-:10];
        u3_cos[j][p] <= COS[idx];
        u3_sin[j][p] <= COS[10'(idx-10'(TRIG_SIZE/4))];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frequency integrator
  // ---------------------------------------------------------------------------
  localparam int unsigned FT_SHIFT = 14 - LOGP;

  logic ft_adapt;
  ft_t  ft_step;

  assign ft_adapt = cv[SU3] && (ctl.state == LOCK_SYNC || ctl.state == LOCK_TRACK);
  assign ft_step  = (ft_t'(u3_total) <<< FT_SHIFT) >>> ft_gain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ft_word <= '0;
    end else if (ctl.clear || ctl.cma_entry) begin
      ft_word <= '0;
    end else if (ft_adapt) begin
      ft_word <= sat_ft(ft_word, ft_step);
    end
  end

  // ---------------------------------------------------------------------------
  // Derotation products
  // ---------------------------------------------------------------------------
  dprod_t [P-1:0][2-1:0] d2_uc_re;
  dprod_t [P-1:0][2-1:0] d2_us_im;
  dprod_t [P-1:0][2-1:0] d2_uc_im;
  dprod_t [P-1:0][2-1:0] d2_us_re;
  trig_t  [P-1:0][2-1:0] d2_cos;
  trig_t  [P-1:0][2-1:0] d2_sin;
  ang_t   [P-1:0][2-1:0] d2_phi;
  logic                  d2_init;

  always_ff @(posedge clk) begin
    d2_cos  <= u3_cos;
    d2_sin  <= u3_sin;
    d2_phi  <= u3_phi;
    d2_init <= u3_init;
    for (int j = 0; j < P; j++) begin
      for (int p = 0; p < 2; p++) begin
        d2_uc_re[j][p] <= dprod_t'(cu[SU3][j][p].re) * dprod_t'(u3_cos[j][p]);
        d2_us_im[j][p] <= dprod_t'(cu[SU3][j][p].im) * dprod_t'(u3_sin[j][p]);
        d2_uc_im[j][p] <= dprod_t'(cu[SU3][j][p].im) * dprod_t'(u3_cos[j][p]);
        d2_us_re[j][p] <= dprod_t'(cu[SU3][j][p].re) * dprod_t'(u3_sin[j][p]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Derotated symbols
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    out_cos  <= d2_cos;
    out_sin  <= d2_sin;
    out_phi  <= d2_phi;
    out_init <= d2_init;
    for (int j = 0; j < P; j++) begin
      for (int p = 0; p < 2; p++) begin
        out_z[j][p].re <= sat_sym((d2_uc_re[j][p] + d2_us_im[j][p] + dprod_t'(512)) >>> 10);
        out_z[j][p].im <= sat_sym((d2_uc_im[j][p] - d2_us_re[j][p] + dprod_t'(512)) >>> 10);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat fields at the derotated symbols
  // ---------------------------------------------------------------------------
  assign out_valid  = cv[NCARRY-1];
  assign out_tag    = cinfo[NCARRY-1].tag;
  assign out_mod16  = cinfo[NCARRY-1].mod16;
  assign out_pick_u = cpick_u[NCARRY-1];
  assign out_pick_s = cpick_s[NCARRY-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reference copy of the last unwrapped phase, kept apart from phi_last so
  // the continuity check does not reuse the datapath register.
  ang_t chk_phi_last[2];
  logic chk_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_phi_last <= '{default: '0};
      chk_seen     <= 1'b0;
    end else if (ctl.clear) begin
      chk_seen <= 1'b0;
    end else if (cv[SU3]) begin
      for (int p = 0; p < 2; p++) chk_phi_last[p] <= u3_phi[P-1][p];
      chk_seen <= 1'b1;
    end
  end

  function automatic logic phase_close(input ang_t a, input ang_t b);
    logic signed [ANG_W-1:0] d;
    d = $signed(a - b);
    return (d <= $signed(ANG_W'(1 << 13))) && (d >= -$signed(ANG_W'(1 << 13)));
  endfunction

  logic chk_in_beat;
  logic chk_across;

  always_comb begin
    chk_in_beat = 1'b1;
    for (int j = 1; j < P; j++) begin
      for (int p = 0; p < 2; p++)
      chk_in_beat = chk_in_beat && phase_close(u3_phi[j][p], u3_phi[j-1][p]);
    end
    chk_across = phase_close(u3_phi[0][0], chk_phi_last[0]) &&
        phase_close(u3_phi[0][1], chk_phi_last[1]);
  end

  a_unwrap_cont :
  assert property (@(posedge clk) disable iff (!rst_n) cv[SU3] |-> chk_in_beat);

  a_unwrap_cont_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cv[SU3] && chk_seen && !u3_init) |-> chk_across);

`endif

endmodule
