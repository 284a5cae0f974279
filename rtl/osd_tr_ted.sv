// =============================================================================
// osd_tr_ted.sv : clock-tone products and window sums
// =============================================================================

module osd_tr_ted
  import osd_pkg::*;
#(
    parameter osd_cfg_t    CFG       = OSD_CFG_DEFAULT,
    parameter type         tr_beat_t = logic,
    parameter int unsigned ACC_W     = 32
) (
    input logic clk,
    input logic rst_n,

    // Control
    input logic       active,
    input logic       clear,
    input logic [5:0] ted_window,

    // Output beats, the tag is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input tr_beat_t tr_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    // Window hand-over to the determinant
    input  logic                         det_idle,
    output logic                         take,
    output logic signed [8:0][ACC_W-1:0] window,
    output logic                         par_last
);

  localparam int unsigned NS = 2 * CFG.p;
  localparam int unsigned LOG_P = $clog2(CFG.p);
  localparam int unsigned DIFF_W = SMP_W + 1;
  localparam int unsigned SQ_W = 2 * SMP_W;
  localparam int unsigned MD_W = SMP_W + DIFF_W;
  localparam int unsigned BEAT_W = 27;
  localparam int unsigned WC_W = 9;
  localparam int unsigned N_SQ = 4 * CFG.p;
  localparam int unsigned N_E = 8 * CFG.p;
  localparam int unsigned N_G = 2 * CFG.p;
  localparam int unsigned TED_LAT = 4;

  // Window value order
  localparam int unsigned W_QX = 0;
  localparam int unsigned W_QY = 1;
  localparam int unsigned W_GX = 2;
  localparam int unsigned W_GY = 3;
  localparam int unsigned W_R = 4;
  localparam int unsigned W_I = 5;
  localparam int unsigned W_TR = 6;
  localparam int unsigned W_TI = 7;
  localparam int unsigned W_E = 8;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [SQ_W-1:0] sq_t;
  typedef logic signed [MD_W-1:0] md_t;
  typedef logic signed [BEAT_W-1:0] beat_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Odd samples and odd product pairs subtract
  function automatic logic [N_SQ-1:0] odd_pairs();
    logic [N_SQ-1:0] mask;
    for (int unsigned k = 0; k < N_SQ; k++) begin
      mask[k] = ((k / 2) % 2) == 1;
    end
    return mask;
  endfunction

  function automatic logic [N_SQ-1:0] alternate(input logic [N_SQ-1:0] base);
    logic [N_SQ-1:0] mask;
    for (int unsigned k = 0; k < N_SQ; k++) begin
      mask[k] = base[k] ^ (((k / 2) % 2) == 1);
    end
    return mask;
  endfunction

  function automatic logic [N_SQ-1:0] every_second();
    logic [N_SQ-1:0] mask;
    for (int unsigned k = 0; k < N_SQ; k++) begin
      mask[k] = (k % 2) == 1;
    end
    return mask;
  endfunction

  localparam logic [N_SQ-1:0] NEG_Q = odd_pairs();
  localparam logic [N_SQ-1:0] NEG_I = alternate(every_second());
  localparam logic [N_SQ-1:0] NEG_TI = every_second();

  // ---------------------------------------------------------------------------
  // Previous centre and midpoint, per polarization
  // ---------------------------------------------------------------------------
  osd_smp_t prev_centre_q[2];
  osd_smp_t prev_mid_q   [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pol = 0; pol < 2; pol++) begin
        prev_centre_q[pol] <= '0;
        prev_mid_q[pol]    <= '0;
      end
    end else if (clear) begin
      for (int pol = 0; pol < 2; pol++) begin
        prev_centre_q[pol] <= '0;
        prev_mid_q[pol]    <= '0;
      end
    end else if (tr_beat.valid) begin
      prev_centre_q[0] <= tr_beat.x[NS-2];
      prev_mid_q[0]    <= tr_beat.x[NS-1];
      prev_centre_q[1] <= tr_beat.y[NS-2];
      prev_mid_q[1]    <= tr_beat.y[NS-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Products, one register stage
  // ---------------------------------------------------------------------------
  // Sample terms are ordered [sample][pair], symbol terms [symbol][pair]
  sq_t [N_SQ-1:0] sq_x_q;
  sq_t [N_SQ-1:0] sq_y_q;
  sq_t [N_SQ-1:0] xy_re_q;
  sq_t [N_SQ-1:0] xy_im_q;
  md_t [ N_G-1:0] gx_q;
  md_t [ N_G-1:0] gy_q;
  md_t [N_SQ-1:0] t_re_q;
  md_t [N_SQ-1:0] t_im_q;

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NS; i++) begin
      osd_smp_t x;
      osd_smp_t y;
      x = tr_beat.x[i];
      y = tr_beat.y[i];
      sq_x_q[2*i]    <= sq_t'(x.re) * sq_t'(x.re);
      sq_x_q[2*i+1]  <= sq_t'(x.im) * sq_t'(x.im);
      sq_y_q[2*i]    <= sq_t'(y.re) * sq_t'(y.re);
      sq_y_q[2*i+1]  <= sq_t'(y.im) * sq_t'(y.im);
      xy_re_q[2*i]   <= sq_t'(x.re) * sq_t'(y.re);
      xy_re_q[2*i+1] <= sq_t'(x.im) * sq_t'(y.im);
      xy_im_q[2*i]   <= sq_t'(x.im) * sq_t'(y.re);
      xy_im_q[2*i+1] <= sq_t'(x.re) * sq_t'(y.im);
    end
    for (int unsigned n = 0; n < CFG.p; n++) begin
      osd_smp_t mid_x;
      osd_smp_t mid_y;
      osd_smp_t early_x;
      osd_smp_t early_y;
      diff_t    dx_re;
      diff_t    dx_im;
      diff_t    dy_re;
      diff_t    dy_im;
      if (n == 0) begin
        early_x = prev_centre_q[0];
        early_y = prev_centre_q[1];
        mid_x   = prev_mid_q[0];
        mid_y   = prev_mid_q[1];
      end else begin
        early_x = tr_beat.x[2*n-2];
        early_y = tr_beat.y[2*n-2];
        mid_x   = tr_beat.x[2*n-1];
        mid_y   = tr_beat.y[2*n-1];
      end
      dx_re = diff_t'(early_x.re) - diff_t'(tr_beat.x[2*n].re);
      dx_im = diff_t'(early_x.im) - diff_t'(tr_beat.x[2*n].im);
      dy_re = diff_t'(early_y.re) - diff_t'(tr_beat.y[2*n].re);
      dy_im = diff_t'(early_y.im) - diff_t'(tr_beat.y[2*n].im);
      gx_q[2*n]     <= md_t'(mid_x.re) * md_t'(dx_re);
      gx_q[2*n+1]   <= md_t'(mid_x.im) * md_t'(dx_im);
      gy_q[2*n]     <= md_t'(mid_y.re) * md_t'(dy_re);
      gy_q[2*n+1]   <= md_t'(mid_y.im) * md_t'(dy_im);
      t_re_q[4*n]   <= md_t'(mid_x.re) * md_t'(dy_re);
      t_re_q[4*n+1] <= md_t'(mid_x.im) * md_t'(dy_im);
      t_re_q[4*n+2] <= md_t'(dx_re) * md_t'(mid_y.re);
      t_re_q[4*n+3] <= md_t'(dx_im) * md_t'(mid_y.im);
      t_im_q[4*n]   <= md_t'(mid_x.im) * md_t'(dy_re);
      t_im_q[4*n+1] <= md_t'(mid_x.re) * md_t'(dy_im);
      t_im_q[4*n+2] <= md_t'(dx_im) * md_t'(mid_y.re);
      t_im_q[4*n+3] <= md_t'(dx_re) * md_t'(mid_y.im);
    end
  end

  // ---------------------------------------------------------------------------
  // Beat sums, three stages
  // ---------------------------------------------------------------------------
  beat_t [8:0] beat_sum;

  osd_tr_tree #(
      .TERMS (N_SQ),
      .TERM_W(SQ_W),
      .SUM_W (BEAT_W),
      .NEG   (NEG_Q)
  ) u_qx (
      .clk  (clk),
      .terms(sq_x_q),
      .sum  (beat_sum[W_QX])
  );

  osd_tr_tree #(
      .TERMS (N_SQ),
      .TERM_W(SQ_W),
      .SUM_W (BEAT_W),
      .NEG   (NEG_Q)
  ) u_qy (
      .clk  (clk),
      .terms(sq_y_q),
      .sum  (beat_sum[W_QY])
  );

  osd_tr_tree #(
      .TERMS (N_E),
      .TERM_W(SQ_W),
      .SUM_W (BEAT_W)
  ) u_energy (
      .clk  (clk),
      .terms({sq_x_q, sq_y_q}),
      .sum  (beat_sum[W_E])
  );

  osd_tr_tree #(
      .TERMS (N_SQ),
      .TERM_W(SQ_W),
      .SUM_W (BEAT_W),
      .NEG   (NEG_Q)
  ) u_r (
      .clk  (clk),
      .terms(xy_re_q),
      .sum  (beat_sum[W_R])
  );

  osd_tr_tree #(
      .TERMS (N_SQ),
      .TERM_W(SQ_W),
      .SUM_W (BEAT_W),
      .NEG   (NEG_I)
  ) u_i (
      .clk  (clk),
      .terms(xy_im_q),
      .sum  (beat_sum[W_I])
  );

  osd_tr_tree #(
      .TERMS (N_G),
      .TERM_W(MD_W),
      .SUM_W (BEAT_W)
  ) u_gx (
      .clk  (clk),
      .terms(gx_q),
      .sum  (beat_sum[W_GX])
  );

  osd_tr_tree #(
      .TERMS (N_G),
      .TERM_W(MD_W),
      .SUM_W (BEAT_W)
  ) u_gy (
      .clk  (clk),
      .terms(gy_q),
      .sum  (beat_sum[W_GY])
  );

  osd_tr_tree #(
      .TERMS (N_SQ),
      .TERM_W(MD_W),
      .SUM_W (BEAT_W)
  ) u_tr (
      .clk  (clk),
      .terms(t_re_q),
      .sum  (beat_sum[W_TR])
  );

  osd_tr_tree #(
      .TERMS (N_SQ),
      .TERM_W(MD_W),
      .SUM_W (BEAT_W),
      .NEG   (NEG_TI)
  ) u_ti (
      .clk  (clk),
      .terms(t_im_q),
      .sum  (beat_sum[W_TI])
  );

  // ---------------------------------------------------------------------------
  // Valid bits, products (b + 1) to sums (b + 4)
  // ---------------------------------------------------------------------------
  logic [TED_LAT-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[TED_LAT-2:0], tr_beat.valid} & {TED_LAT{active}};
    end
  end

  // ---------------------------------------------------------------------------
  // Window accumulation
  // ---------------------------------------------------------------------------
  logic [WC_W-1:0] count_q;
  logic [WC_W-1:0] window_beats;
  logic            beat_in;
  logic            close;
  acc_t [     8:0] acc_q;
  acc_t [     8:0] total;
  acc_t [     8:0] window_q;
  logic            par_last_q;

  assign window_beats = WC_W'((ted_window == '0) ? 6'd1 : ted_window) << (3 - LOG_P);
  assign beat_in      = valid_q[TED_LAT-1] && active;
  assign close        = beat_in && (count_q >= window_beats - 1'b1);
  assign take         = close && det_idle;

  always_comb begin
    for (int unsigned k = 0; k < 9; k++) begin
      total[k] = $signed(acc_q[k]) + acc_t'($signed(beat_sum[k]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q    <= '0;
      acc_q      <= '0;
      par_last_q <= 1'b0;
    end else if (clear || !active) begin
      count_q <= '0;
      acc_q   <= '0;
      if (clear) begin
        par_last_q <= 1'b0;
      end
    end else if (close) begin
      count_q    <= '0;
      acc_q      <= '0;
      par_last_q <= ($signed(total[W_QX]) + $signed(total[W_QY])) < 0;
    end else if (beat_in) begin
      count_q <= count_q + 1'b1;
      acc_q   <= total;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      window_q <= total;
    end
  end

  assign window   = window_q;
  assign par_last = par_last_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_close_restarts;
    @(posedge clk) disable iff (!rst_n) close |=> count_q == '0 && acc_q == '0;
  endproperty
  a_close_restarts :
  assert property (p_close_restarts);

  property p_take_when_idle;
    @(posedge clk) disable iff (!rst_n) take |-> det_idle && close;
  endproperty
  a_take_when_idle :
  assert property (p_take_when_idle);
`endif

endmodule
