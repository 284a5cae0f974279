// =============================================================================
// osd_cpr_window.sv : phase metrics and sliding window sums
// =============================================================================

module osd_cpr_window
  import osd_pkg::*;
  import osd_cpr_trig_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Tracker output beat, one symbol behind the input beat
    input logic                             in_valid,
    input osd_tag_t                         in_tag,
    input logic                             in_mod16,
    input logic     [      5:0]             in_window,
    input osd_sym_t [CFG.p-1:0][2-1:0]      in_sym,
    input osd_sym_t [CFG.p-1:0][2-1:0]      in_u,
    input logic     [CFG.p-1:0][  1:0][7:0] in_v_re,
    input logic     [CFG.p-1:0][  1:0][7:0] in_v_im,

    // Window sums of the beat L beats back
    output logic                                            out_valid,
    output osd_tag_t                                        out_tag,
    output logic                                            out_mod16,
    output osd_sym_t [CFG.p-1:0][       2-1:0]              out_u,
    output osd_sym_t [    2-1:0][       2-1:0]              out_pick_u,
    output osd_sym_t [    2-1:0][TRK_TAPS-1:0][2-1:0]       out_pick_s,
    output logic     [CFG.p-1:0][         1:0][ 15:0][12:0] out_bps,
    output logic     [CFG.p-1:0][         1:0][ 21:0]       out_vv_re,
    output logic     [CFG.p-1:0][         1:0][ 21:0]       out_vv_im,
    output logic     [CFG.p-1:0][         1:0][ 21:0]       out_vv_nre,
    output logic     [CFG.p-1:0][         1:0][ 21:0]       out_vv_nim
);

  // ---------------------------------------------------------------------------
  // Sizes and formats
  // ---------------------------------------------------------------------------
  localparam int unsigned P = CFG.p;
  localparam int unsigned LOGP = $clog2(P);
  localparam int unsigned LOOK = (15 + P - 1) / P;
  localparam int unsigned NBH = LOOK + 1 + (17 + P - 1) / P;
  localparam int unsigned NH = NBH * P;
  localparam int unsigned BASE = NH - (LOOK + 1) * P;
  localparam int unsigned NK = BPS_PHASES;
  localparam int unsigned MET_W = 8;
  localparam int unsigned CB_W = 13;
  localparam int unsigned G_W = 17;
  localparam int unsigned CV_W = 22;
  localparam int unsigned IDX_W = $clog2(NH);
  localparam int unsigned PICK_W = (LOGP > 1) ? LOGP - 1 : 1;

  typedef logic [CB_W-1:0] cb_t;
  typedef logic signed [CV_W-1:0] cv_t;

  // ---------------------------------------------------------------------------
  // Beat fields carried to the history
  // ---------------------------------------------------------------------------
  typedef struct packed {
    osd_tag_t   tag;
    logic       mod16;
    logic [5:0] window;
  } beat_info_t;

  localparam int unsigned CARRY = 5;

  logic                                 carry_valid[CARRY];
  beat_info_t [CARRY-1:0]               carry_info;
  osd_sym_t   [CARRY-1:0][P-1:0][2-1:0] carry_sym;
  osd_sym_t   [CARRY-1:0][P-1:0][2-1:0] carry_u;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < CARRY; s++) carry_valid[s] <= 1'b0;
    end else if (clear) begin
      for (int s = 0; s < CARRY; s++) carry_valid[s] <= 1'b0;
    end else begin
      carry_valid[0] <= in_valid;
      for (int s = 1; s < CARRY; s++) carry_valid[s] <= carry_valid[s-1];
    end
  end

  always_ff @(posedge clk) begin
    carry_info[0] <= '{tag: in_tag, mod16: in_mod16, window: in_window};
    carry_sym[0]  <= in_sym;
    carry_u[0]    <= in_u;
    for (int s = 1; s < CARRY; s++) begin
      carry_info[s] <= carry_info[s-1];
      carry_sym[s]  <= carry_sym[s-1];
      carry_u[s]    <= carry_u[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Test-phase metrics and fourth-power terms per symbol
  // ---------------------------------------------------------------------------
  cb_t [P-1:0][2-1:0][NK-1:0] m4_metric;
  cv_t [P-1:0][2-1:0] v4_re;
  cv_t [P-1:0][2-1:0] v4_im;

  for (genvar j = 0; j < P; j++) begin : g_sym
    for (genvar p = 0; p < 2; p++) begin : g_pol
      logic        [NK-1:0][MET_W-1:0] metric;
      logic signed [ G_W-1:0]          vv_re;
      logic signed [ G_W-1:0]          vv_im;

      osd_cpr_metric u_metric (
          .clk   (clk),
          .u     (in_u[j][p]),
          .v_re  (in_v_re[j][p]),
          .v_im  (in_v_im[j][p]),
          .metric(metric),
          .vv_re (vv_re),
          .vv_im (vv_im)
      );

      for (genvar k = 0; k < NK; k++) begin : g_phase
        assign m4_metric[j][p][k] = CB_W'(metric[k]);
      end
      assign v4_re[j][p] = CV_W'(vv_re);
      assign v4_im[j][p] = CV_W'(vv_im);
    end
  end

  // ---------------------------------------------------------------------------
  // Prefix within the beat, first levels
  // ---------------------------------------------------------------------------
  localparam int unsigned LEV1 = (LOGP < 2) ? LOGP : 2;

  cb_t [P-1:0][2-1:0][NK-1:0] pf1_bps;
  cv_t [P-1:0][2-1:0] pf1_vv_re;
  cv_t [P-1:0][2-1:0] pf1_vv_im;

  always_ff @(posedge clk) begin
    cb_t [P-1:0][2-1:0][NK-1:0] acc_bps;
    cv_t [P-1:0][2-1:0] acc_vv_re;
    cv_t [P-1:0][2-1:0] acc_vv_im;
    acc_bps   = m4_metric;
    acc_vv_re = v4_re;
    acc_vv_im = v4_im;
    for (int l = 0; l < LEV1; l++) begin
      for (int j = P - 1; j >= (1 << l); j--) begin
        for (int p = 0; p < 2; p++) begin
          for (int k = 0; k < NK; k++) begin
            acc_bps[j][p][k] = acc_bps[j][p][k] + acc_bps[j-(1<<l)][p][k];
          end
          acc_vv_re[j][p] = acc_vv_re[j][p] + acc_vv_re[j-(1<<l)][p];
          acc_vv_im[j][p] = acc_vv_im[j][p] + acc_vv_im[j-(1<<l)][p];
        end
      end
    end
    pf1_bps   <= acc_bps;
    pf1_vv_re <= acc_vv_re;
    pf1_vv_im <= acc_vv_im;
  end

  // ---------------------------------------------------------------------------
  // Last prefix level, running base and history
  // ---------------------------------------------------------------------------
  cb_t                                    base_bps   [     2] [NK];
  cv_t                                    base_vv_re [     2];
  cv_t                                    base_vv_im [     2];
  cb_t                                    hist_bps   [    NH] [ 2] [NK];
  cv_t                                    hist_vv_re [    NH] [ 2];
  cv_t                                    hist_vv_im [    NH] [ 2];
  cb_t        [     P-1:0][2-1:0][NK-1:0] pf2_bps;
  cv_t        [     P-1:0][2-1:0]         pf2_vv_re;
  cv_t        [     P-1:0][2-1:0]         pf2_vv_im;
  logic                                   line_valid [LOOK+1];
  beat_info_t [LOOK+1-1:0]                line_info;
  osd_sym_t   [LOOK+1-1:0][P-1:0][ 2-1:0] line_sym;
  osd_sym_t   [LOOK+1-1:0][P-1:0][ 2-1:0] line_u;
  logic                                   hist_new;
  logic                                   hist_write;

  assign hist_write = carry_valid[CARRY-1] && !clear;

  always_comb begin
    pf2_bps   = pf1_bps;
    pf2_vv_re = pf1_vv_re;
    pf2_vv_im = pf1_vv_im;
    for (int l = LEV1; l < LOGP; l++) begin
      for (int j = P - 1; j >= (1 << l); j--) begin
        for (int p = 0; p < 2; p++) begin
          for (int k = 0; k < NK; k++) begin
            pf2_bps[j][p][k] = pf1_bps[j][p][k] + pf1_bps[j-(1<<l)][p][k];
          end
          pf2_vv_re[j][p] = pf1_vv_re[j][p] + pf1_vv_re[j-(1<<l)][p];
          pf2_vv_im[j][p] = pf1_vv_im[j][p] + pf1_vv_im[j-(1<<l)][p];
        end
      end
    end
  end

  // The history and the bases are reset, because windows of the first beats
  // after a clear read the zero history as symbols with zero terms.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_bps   <= '{default: '0};
      base_vv_re <= '{default: '0};
      base_vv_im <= '{default: '0};
      hist_bps   <= '{default: '0};
      hist_vv_re <= '{default: '0};
      hist_vv_im <= '{default: '0};
      line_valid <= '{default: 1'b0};
      hist_new   <= 1'b0;
    end else if (clear) begin
      base_bps   <= '{default: '0};
      base_vv_re <= '{default: '0};
      base_vv_im <= '{default: '0};
      hist_bps   <= '{default: '0};
      hist_vv_re <= '{default: '0};
      hist_vv_im <= '{default: '0};
      line_valid <= '{default: 1'b0};
      hist_new   <= 1'b0;
    end else begin
      hist_new <= hist_write;
      if (hist_write) begin
        for (int p = 0; p < 2; p++) begin
          for (int k = 0; k < NK; k++) begin
            base_bps[p][k] <= base_bps[p][k] + pf2_bps[P-1][p][k];
          end
          base_vv_re[p] <= base_vv_re[p] + pf2_vv_re[P-1][p];
          base_vv_im[p] <= base_vv_im[p] + pf2_vv_im[P-1][p];
        end
        for (int i = 0; i < NH - P; i++) begin
          hist_bps[i]   <= hist_bps[i+P];
          hist_vv_re[i] <= hist_vv_re[i+P];
          hist_vv_im[i] <= hist_vv_im[i+P];
        end
        for (int j = 0; j < P; j++) begin
          for (int p = 0; p < 2; p++) begin
            for (int k = 0; k < NK; k++) begin
              hist_bps[NH-P+j][p][k] <= base_bps[p][k] + pf2_bps[j][p][k];
            end
            hist_vv_re[NH-P+j][p] <= base_vv_re[p] + pf2_vv_re[j][p];
            hist_vv_im[NH-P+j][p] <= base_vv_im[p] + pf2_vv_im[j][p];
          end
        end
        for (int b = 0; b < LOOK; b++) line_valid[b] <= line_valid[b+1];
        line_valid[LOOK] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hist_write) begin
      for (int b = 0; b < LOOK; b++) begin
        line_info[b] <= line_info[b+1];
        line_sym[b]  <= line_sym[b+1];
        line_u[b]    <= line_u[b+1];
      end
      line_info[LOOK] <= carry_info[CARRY-1];
      line_sym[LOOK]  <= carry_sym[CARRY-1];
      line_u[LOOK]    <= carry_u[CARRY-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Window ends of the leaving beat
  // ---------------------------------------------------------------------------
  localparam int unsigned CENTRE = (TRK_TAPS - 1) / 2;

  logic                                            w1_valid;
  osd_tag_t                                        w1_tag;
  logic                                            w1_mod16;
  osd_sym_t [         P-1:0][       2-1:0]         w1_u;
  osd_sym_t [         2-1:0][       2-1:0]         w1_pick_u;
  osd_sym_t [         2-1:0][TRK_TAPS-1:0][ 2-1:0] w1_pick_s;
  osd_sym_t [P+2*CENTRE-1:0][       2-1:0]         line_sym_ext;
  osd_sym_t [  P+CENTRE-1:0][       2-1:0]         line_u_ext;
  cb_t      [         P-1:0][       2-1:0][NK-1:0] w1_bps_hi;
  cb_t      [         P-1:0][       2-1:0][NK-1:0] w1_bps_lo;
  cv_t      [         P-1:0][       2-1:0]         w1_vv_re_hi;
  cv_t      [         P-1:0][       2-1:0]         w1_vv_re_lo;
  cv_t      [         P-1:0][       2-1:0]         w1_vv_im_hi;
  cv_t      [         P-1:0][       2-1:0]         w1_vv_im_lo;
  logic     [           4:0]                       win_hi;
  logic     [           4:0]                       win_lo;
  logic     [    PICK_W-1:0]                       pick0;

  assign win_hi = 5'((line_info[0].window - 6'd1) >> 1);
  assign win_lo = 5'(line_info[0].window >> 1);
  assign pick0  = (P > 2) ? PICK_W'(line_info[0].tag.beat_idx) : '0;

  // Entry e of the leaving beat and its successor is symbol bP - CENTRE + e
  always_comb begin
    for (int e = 0; e < P; e++) begin
      line_sym_ext[e] = line_sym[0][e];
      line_u_ext[e]   = line_u[0][e];
    end
    for (int e = 0; e < 2 * CENTRE; e++) line_sym_ext[P+e] = line_sym[1][e];
    for (int e = 0; e < CENTRE; e++) line_u_ext[P+e] = line_u[1][e];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid <= 1'b0;
    end else begin
      w1_valid <= hist_new && line_valid[0] && !clear;
    end
  end

  always_ff @(posedge clk) begin
    w1_tag   <= line_info[0].tag;
    w1_mod16 <= line_info[0].mod16;
    for (int j = 0; j < P; j++) w1_u[j] <= line_u_ext[j+CENTRE];
    for (int i = 0; i < 2; i++) begin
      for (int p = 0; p < 2; p++) begin
        w1_pick_u[i][p] <= line_u_ext[int'(pick0)+i*(P/2)+CENTRE][p];
        for (int t = 0; t < TRK_TAPS; t++) begin
          w1_pick_s[i][t][p] <= line_sym_ext[int'(pick0)+i*(P/2)+t][p];
        end
      end
    end
    for (int j = 0; j < P; j++) begin
      logic [IDX_W-1:0] idx_hi;
      logic [IDX_W-1:0] idx_lo;
      idx_hi = IDX_W'(BASE + CENTRE + j) + IDX_W'(win_hi);
      idx_lo = IDX_W'(BASE + CENTRE + j - 1) - IDX_W'(win_lo);
      for (int p = 0; p < 2; p++) begin
        for (int k = 0; k < NK; k++) begin
          w1_bps_hi[j][p][k] <= hist_bps[idx_hi][p][k];
          w1_bps_lo[j][p][k] <= hist_bps[idx_lo][p][k];
        end
        w1_vv_re_hi[j][p] <= hist_vv_re[idx_hi][p];
        w1_vv_re_lo[j][p] <= hist_vv_re[idx_lo][p];
        w1_vv_im_hi[j][p] <= hist_vv_im[idx_hi][p];
        w1_vv_im_lo[j][p] <= hist_vv_im[idx_lo][p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= w1_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    out_tag    <= w1_tag;
    out_mod16  <= w1_mod16;
    out_u      <= w1_u;
    out_pick_u <= w1_pick_u;
    out_pick_s <= w1_pick_s;
    for (int j = 0; j < P; j++) begin
      for (int p = 0; p < 2; p++) begin
        for (int k = 0; k < NK; k++) begin
          out_bps[j][p][k] <= w1_bps_hi[j][p][k] - w1_bps_lo[j][p][k];
        end
        out_vv_re[j][p]  <= w1_vv_re_hi[j][p] - w1_vv_re_lo[j][p];
        out_vv_im[j][p]  <= w1_vv_im_hi[j][p] - w1_vv_im_lo[j][p];
        out_vv_nre[j][p] <= w1_vv_re_lo[j][p] - w1_vv_re_hi[j][p];
        out_vv_nim[j][p] <= w1_vv_im_lo[j][p] - w1_vv_im_hi[j][p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (LOOK * P >= 15 + CENTRE)
    else $fatal(1, "lookahead shorter than the widest window behind the tracker");
    assert (BASE + CENTRE >= 17)
    else $fatal(1, "history shorter than the widest window");
  end

  a_window_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_valid[0] |-> (line_info[0].window >= 6'd1 && line_info[0].window <= 6'(CPR_WIN_MAX)));

  a_out_after_hist :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(hist_new, 2));
`endif

endmodule
