// =============================================================================
// osd_mimo_rot_upd.sv : input rotator pairing, gradient and update
// =============================================================================

module osd_mimo_rot_upd
  import osd_pkg::*;
  import osd_mimo_pkg::*;
#(
    parameter osd_cfg_t CFG       = OSD_CFG_DEFAULT,
    parameter type      tr_beat_t = logic,
    parameter type      eq_beat_t = logic,
    parameter type      dd_ref_t  = logic
) (
    input logic clk,
    input logic rst_n,

    // Only the rotator fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_ctx_cfg_t ctx_cfg,
    input osd_ctx_ctl_t ctl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Input samples before the rotation, equalized beats and references
    input tr_beat_t tr_beat,
    input eq_beat_t eq_beat,
    input dd_ref_t  dd_ref,

    // Taps C - 1 to C + 1 of filters xx, xy, yx, yy of the active bank
    input osd_tap_t [ROT_TAPS-1:0][3:0] grad_taps,

    output osd_rot_mat_t rot
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned P = CFG.p;
  localparam int unsigned NTAPS = CFG.ntaps;
  localparam int unsigned HALF_P = P / 2;
  localparam int unsigned CENTRE = 2 * (NTAPS / 4);
  localparam int unsigned RAW_DEPTH = CENTRE + ROT_SPAN;
  localparam int unsigned RAW_EXT = RAW_DEPTH + 2 * P;
  localparam int unsigned LOOKAHEAD = (15 + P - 1) / P;
  localparam int unsigned DEPTH = 1 << $clog2(LOOKAHEAD + CPR_LAT + 1);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PICK_LAT = ROT_LAT + MIMO_LAT;
  localparam int unsigned STEP_W = 5;

  localparam int unsigned ERR_W = SYM_W + 1;
  localparam int unsigned PROD_W = EPS_W + SMP_W;
  localparam int unsigned SUM_W = PROD_W + 2;
  localparam int unsigned GRAD_W = SUM_W + $clog2(ROT_TAPS);
  localparam int unsigned DELTA_W = RACC_W + 2;
  localparam int unsigned NEXT_W = DELTA_W + 2;

  localparam logic [BEAT_IDX_W-1:0] PICK_MASK = BEAT_IDX_W'(HALF_P - 1);

  localparam logic signed [SUM_W-1:0] EPS_HALF = SUM_W'(1) <<< (TAP_FRAC - 1);
  localparam logic signed [SUM_W-1:0] EPS_MAX = SUM_W'((1 << (EPS_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] EPS_MIN = -SUM_W'(1 << (EPS_W - 1));
  localparam logic signed [GRAD_W-1:0] DELTA_MAX = GRAD_W'((1 << (DELTA_W - 1)) - 1);
  localparam logic signed [GRAD_W-1:0] DELTA_MIN = -GRAD_W'(1 << (DELTA_W - 1));
  localparam logic signed [NEXT_W-1:0] RACC_MAX = NEXT_W'((1 << (RACC_W - 1)) - 1);
  localparam logic signed [NEXT_W-1:0] RACC_MIN = -NEXT_W'(1 << (RACC_W - 1));
  localparam int unsigned ROUND_SHIFT = RACC_FRAC - ROT_FRAC;
  localparam logic signed [RACC_W:0] ROT_HALF = (RACC_W + 1)'(1) <<< (ROUND_SHIFT - 1);
  localparam logic signed [RACC_W:0] ROT_MAX = (RACC_W + 1)'((1 << (ROT_W - 1)) - 1);
  localparam logic signed [RACC_W:0] ROT_MIN = -(RACC_W + 1)'(1 << (ROT_W - 1));

  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [EPS_W-1:0] eps_t;
  typedef logic signed [RACC_W-1:0] racc_t;

  typedef struct packed {
    err_t re;
    err_t im;
  } cerr_t;

  typedef struct packed {
    eps_t re;
    eps_t im;
  } ceps_t;

  typedef struct packed {
    racc_t re;
    racc_t im;
  } cracc_t;

  // Raw input samples of the picks, [pick][gradient tap][polarization]
  typedef osd_smp_t [1:0][ROT_TAPS-1:0][1:0] raw_pick_t;

  // Pairing buffer word, outputs [pick][polarization]
  typedef struct packed {
    logic [BEAT_IDX_W-1:0]  beat_idx;
    logic                   framed;
    logic [NCO_EPOCH_W-1:0] nco_epoch;
    osd_sym_t [1:0][1:0]    out;
    raw_pick_t              raw;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // ---------------------------------------------------------------------------
  // Control set copy
  // ---------------------------------------------------------------------------
  logic              beat_in;
  logic              cfg_taken;
  logic              cfg_epoch_last;
  logic              cfg_load;
  logic [STEP_W-1:0] step_q;
  logic [STEP_W-1:0] leak_q;

  assign beat_in  = tr_beat.valid & ~ctl.clear;
  assign cfg_load = !cfg_taken || tr_beat.tag.sof || (tr_beat.tag.cfg_epoch != cfg_epoch_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_taken      <= 1'b0;
      cfg_epoch_last <= 1'b0;
      step_q         <= '0;
      leak_q         <= '0;
    end else if (ctl.clear) begin
      cfg_taken      <= 1'b0;
      cfg_epoch_last <= 1'b0;
      step_q         <= '0;
      leak_q         <= '0;
    end else if (beat_in) begin
      cfg_taken      <= 1'b1;
      cfg_epoch_last <= tr_beat.tag.cfg_epoch;
      if (cfg_load) begin
        step_q <= ctx_cfg.rot_step;
        leak_q <= ctx_cfg.rot_leak;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Raw samples under the gradient taps of the picks
  // ---------------------------------------------------------------------------
  osd_smp_t  [1:0][    2*P-1:0] raw_smp;
  osd_smp_t  [1:0][RAW_EXT-1:0] raw_ext;
  raw_pick_t                    raw_pick;

  assign raw_smp[0] = tr_beat.x;
  assign raw_smp[1] = tr_beat.y;

  osd_mimo_hist #(
      .CFG  (CFG),
      .DEPTH(RAW_DEPTH)
  ) u_raw_hist (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (ctl.clear),
      .advance(beat_in),
      .smp    (raw_smp),
      .ext    (raw_ext)
  );

  // Sample 2j - C + ROT_SPAN - a of the beat, under gradient tap a, sits
  // at raw_ext[2j + 2 ROT_SPAN - a]
  always_comb begin
    raw_pick = '0;
    for (int jj = 0; jj < HALF_P; jj++) begin
      if ((tr_beat.tag.beat_idx & PICK_MASK) == BEAT_IDX_W'(jj)) begin
        for (int a = 0; a < ROT_TAPS; a++) begin
          for (int p = 0; p < 2; p++) begin
            raw_pick[0][a][p] = raw_ext[p][2*jj+2*ROT_SPAN-a];
            raw_pick[1][a][p] = raw_ext[p][2*(jj+HALF_P)+2*ROT_SPAN-a];
          end
        end
      end
    end
  end

  // Carried alongside the beat to its equalized output
  raw_pick_t [PICK_LAT:1] raw_line;

  always_ff @(posedge clk) begin
    raw_line[1] <= raw_pick;
    for (int s = 2; s <= PICK_LAT; s++) begin
      raw_line[s] <= raw_line[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Pairing buffer
  // ---------------------------------------------------------------------------
  entry_t               wr_entry;
  entry_t               rd_entry;
  logic   [ENTRY_W-1:0] rd_word;
  logic                 wr_en;
  logic   [ ADDR_W-1:0] wr_addr;
  logic                 rd_en;
  logic   [ ADDR_W-1:0] rd_addr;
  logic   [  DEPTH-1:0] entry_valid;

  assign wr_en   = eq_beat.valid & ~ctl.clear;
  assign wr_addr = eq_beat.tag.beat_idx[ADDR_W-1:0];
  assign rd_addr = dd_ref.tag.beat_idx[ADDR_W-1:0];
  assign rd_en   = dd_ref.valid & ~ctl.clear & ~(wr_en && wr_addr == rd_addr);

  always_comb begin
    wr_entry           = '0;
    wr_entry.beat_idx  = eq_beat.tag.beat_idx;
    wr_entry.framed    = eq_beat.tag.framed;
    wr_entry.nco_epoch = eq_beat.tag.nco_epoch;
    wr_entry.raw       = raw_line[PICK_LAT];
    for (int jj = 0; jj < HALF_P; jj++) begin
      if ((eq_beat.tag.beat_idx & PICK_MASK) == BEAT_IDX_W'(jj)) begin
        wr_entry.out[0][0] = eq_beat.x[jj];
        wr_entry.out[0][1] = eq_beat.y[jj];
        wr_entry.out[1][0] = eq_beat.x[jj+HALF_P];
        wr_entry.out[1][1] = eq_beat.y[jj+HALF_P];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else if (ctl.clear) begin
      entry_valid <= '0;
    end else if (wr_en) begin
      entry_valid[wr_addr] <= 1'b1;
    end
  end

  osd_ram_1r1w #(
      .CFG  (CFG),
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_entry),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_word)
  );

  assign rd_entry = entry_t'(rd_word);

  // ---------------------------------------------------------------------------
  // Stage d + 1: tags compared, error
  // ---------------------------------------------------------------------------
  logic                            read_valid;
  osd_sym_t [            1:0][1:0] read_ref;
  logic     [ BEAT_IDX_W-1:0]      read_beat_idx;
  logic                            read_framed;
  logic     [NCO_EPOCH_W-1:0]      read_nco_epoch;
  logic                            paired;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= rd_en & entry_valid[rd_addr];
    end
  end

  always_ff @(posedge clk) begin
    read_ref       <= dd_ref.ref_rot;
    read_beat_idx  <= dd_ref.tag.beat_idx;
    read_framed    <= dd_ref.tag.framed;
    read_nco_epoch <= dd_ref.tag.nco_epoch;
  end

  assign paired = read_valid && !ctl.clear && rd_entry.beat_idx == read_beat_idx &&
      rd_entry.framed == read_framed && rd_entry.nco_epoch == read_nco_epoch;

  logic                 err_valid;
  cerr_t     [1:0][1:0] err;
  raw_pick_t            err_raw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
    end else begin
      err_valid <= paired;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int o = 0; o < 2; o++) begin
        err[i][o].re <= ERR_W'($signed(read_ref[i][o].re)) - ERR_W'($signed(rd_entry.out[i][o].re));
        err[i][o].im <= ERR_W'($signed(read_ref[i][o].im)) - ERR_W'($signed(rd_entry.out[i][o].im));
      end
    end
    err_raw <= rd_entry.raw;
  end

  // ---------------------------------------------------------------------------
  // Sums of two products a * conj(b)
  // ---------------------------------------------------------------------------
  // The terms of each product are a.re b.re, a.im b.im, a.im b.re and
  // a.re b.im, and the result is indexed [re, im].
  function automatic logic signed [1:0][SUM_W-1:0] conj_sum(
      input logic signed [1:0][3:0][PROD_W-1:0] terms);
    logic signed [1:0][      3:0][SUM_W-1:0] wide;
    logic signed [1:0][SUM_W-1:0]            total;
    for (int n = 0; n < 2; n++) begin
      for (int t = 0; t < 4; t++) begin
        wide[n][t] = SUM_W'($signed(terms[n][t]));
      end
    end
    total[0] = (wide[0][0] + wide[0][1]) + (wide[1][0] + wide[1][1]);
    total[1] = (wide[0][2] - wide[0][3]) + (wide[1][2] - wide[1][3]);
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage d + 2: back-projection products with the conjugate taps
  // ---------------------------------------------------------------------------
  // Indexed [gradient tap][pick][rotated polarization][output polarization][term]
  logic                                                       bprod_valid;
  logic signed [ROT_TAPS-1:0][1:0][1:0][1:0][3:0][PROD_W-1:0] bprod;
  raw_pick_t                                                  bprod_raw;

  always_ff @(posedge clk) begin
    for (int a = 0; a < ROT_TAPS; a++) begin
      for (int i = 0; i < 2; i++) begin
        for (int q = 0; q < 2; q++) begin
          for (int o = 0; o < 2; o++) begin
            bprod[a][i][q][o][0] <= $signed(err[i][o].re) * $signed(grad_taps[a][2*o+q].re);
            bprod[a][i][q][o][1] <= $signed(err[i][o].im) * $signed(grad_taps[a][2*o+q].im);
            bprod[a][i][q][o][2] <= $signed(err[i][o].im) * $signed(grad_taps[a][2*o+q].re);
            bprod[a][i][q][o][3] <= $signed(err[i][o].re) * $signed(grad_taps[a][2*o+q].im);
          end
        end
      end
    end
    bprod_raw <= err_raw;
  end

  // ---------------------------------------------------------------------------
  // Stage d + 3: back-projection sums
  // ---------------------------------------------------------------------------
  logic                                                 bsum_valid;
  logic signed [ROT_TAPS-1:0][1:0][1:0][1:0][SUM_W-1:0] bsum;
  raw_pick_t                                            bsum_raw;

  always_ff @(posedge clk) begin
    for (int a = 0; a < ROT_TAPS; a++) begin
      for (int i = 0; i < 2; i++) begin
        for (int q = 0; q < 2; q++) begin
          bsum[a][i][q] <= conj_sum(bprod[a][i][q]);
        end
      end
    end
    bsum_raw <= bprod_raw;
  end

  // ---------------------------------------------------------------------------
  // Stage d + 4: back-projected error, rounded and saturated
  // ---------------------------------------------------------------------------
  function automatic eps_t eps_round(input logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] rounded;
    rounded = (value + EPS_HALF) >>> TAP_FRAC;
    if (rounded > EPS_MAX) begin
      return EPS_MAX[EPS_W-1:0];
    end else if (rounded < EPS_MIN) begin
      return EPS_MIN[EPS_W-1:0];
    end
    return rounded[EPS_W-1:0];
  endfunction

  logic                               eps_valid;
  ceps_t     [ROT_TAPS-1:0][1:0][1:0] eps;
  raw_pick_t                          eps_raw;

  always_ff @(posedge clk) begin
    for (int a = 0; a < ROT_TAPS; a++) begin
      for (int i = 0; i < 2; i++) begin
        for (int q = 0; q < 2; q++) begin
          eps[a][i][q].re <= eps_round(bsum[a][i][q][0]);
          eps[a][i][q].im <= eps_round(bsum[a][i][q][1]);
        end
      end
    end
    eps_raw <= bsum_raw;
  end

  // ---------------------------------------------------------------------------
  // Stage d + 5: gradient products with the conjugate raw samples
  // ---------------------------------------------------------------------------
  // Indexed [gradient tap][rotated polarization][input polarization][pick][term]
  logic                                                       gprod_valid;
  logic signed [ROT_TAPS-1:0][1:0][1:0][1:0][3:0][PROD_W-1:0] gprod;

  always_ff @(posedge clk) begin
    for (int a = 0; a < ROT_TAPS; a++) begin
      for (int q = 0; q < 2; q++) begin
        for (int p = 0; p < 2; p++) begin
          for (int i = 0; i < 2; i++) begin
            gprod[a][q][p][i][0] <= $signed(eps[a][i][q].re) * $signed(eps_raw[i][a][p].re);
            gprod[a][q][p][i][1] <= $signed(eps[a][i][q].im) * $signed(eps_raw[i][a][p].im);
            gprod[a][q][p][i][2] <= $signed(eps[a][i][q].im) * $signed(eps_raw[i][a][p].re);
            gprod[a][q][p][i][3] <= $signed(eps[a][i][q].re) * $signed(eps_raw[i][a][p].im);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage d + 6: gradient sums of each tap
  // ---------------------------------------------------------------------------
  logic                                                 tsum_valid;
  logic signed [ROT_TAPS-1:0][1:0][1:0][1:0][SUM_W-1:0] tsum;

  always_ff @(posedge clk) begin
    for (int a = 0; a < ROT_TAPS; a++) begin
      for (int q = 0; q < 2; q++) begin
        for (int p = 0; p < 2; p++) begin
          tsum[a][q][p] <= conj_sum(gprod[a][q][p]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage d + 7: gradient, sum over the taps
  // ---------------------------------------------------------------------------
  logic                                    grad_valid;
  logic signed [1:0][1:0][1:0][GRAD_W-1:0] grad;

  always_ff @(posedge clk) begin
    for (int q = 0; q < 2; q++) begin
      for (int p = 0; p < 2; p++) begin
        for (int c = 0; c < 2; c++) begin
          logic signed [GRAD_W-1:0] total;
          total = '0;
          for (int a = 0; a < ROT_TAPS; a++) begin
            total = total + GRAD_W'($signed(tsum[a][q][p][c]));
          end
          grad[q][p][c] <= total;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage d + 8: step shift
  // ---------------------------------------------------------------------------
  // The shifted gradient is clamped to DELTA_W bits. Any value beyond that
  // range saturates the accumulator anyway, so the clamp changes no result.
  function automatic logic signed [DELTA_W-1:0] step_shift(input logic signed [GRAD_W-1:0] value,
                                                           input logic [STEP_W-1:0] shift);
    logic signed [GRAD_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > DELTA_MAX) begin
      return DELTA_MAX[DELTA_W-1:0];
    end else if (shifted < DELTA_MIN) begin
      return DELTA_MIN[DELTA_W-1:0];
    end
    return shifted[DELTA_W-1:0];
  endfunction

  logic                                     delta_valid;
  logic signed [1:0][1:0][1:0][DELTA_W-1:0] delta;

  always_ff @(posedge clk) begin
    for (int q = 0; q < 2; q++) begin
      for (int p = 0; p < 2; p++) begin
        for (int c = 0; c < 2; c++) begin
          delta[q][p][c] <= step_shift(grad[q][p][c], step_q);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid pipeline of the update
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bprod_valid <= 1'b0;
      bsum_valid  <= 1'b0;
      eps_valid   <= 1'b0;
      gprod_valid <= 1'b0;
      tsum_valid  <= 1'b0;
      grad_valid  <= 1'b0;
      delta_valid <= 1'b0;
    end else if (ctl.clear) begin
      bprod_valid <= 1'b0;
      bsum_valid  <= 1'b0;
      eps_valid   <= 1'b0;
      gprod_valid <= 1'b0;
      tsum_valid  <= 1'b0;
      grad_valid  <= 1'b0;
      delta_valid <= 1'b0;
    end else begin
      bprod_valid <= err_valid;
      bsum_valid  <= bprod_valid;
      eps_valid   <= bsum_valid;
      gprod_valid <= eps_valid;
      tsum_valid  <= gprod_valid;
      grad_valid  <= tsum_valid;
      delta_valid <= grad_valid && step_q != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage d + 9: leak and accumulator update
  // ---------------------------------------------------------------------------
  cracc_t [1:0][1:0] acc;
  cracc_t [1:0][1:0] acc_next;
  logic              adapt;
  logic              to_identity;

  assign adapt       = delta_valid && (ctl.state == LOCK_SYNC || ctl.state == LOCK_TRACK);
  assign to_identity = ctl.clear || ctl.cma_entry;

  function automatic racc_t acc_step(input racc_t value, input logic diagonal_re,
                                     input logic signed [DELTA_W-1:0] change,
                                     input logic [STEP_W-1:0] leak);
    logic signed [  RACC_W:0] offset;
    logic signed [  RACC_W:0] pull;
    logic signed [NEXT_W-1:0] total;
    offset = (RACC_W + 1)'(value);
    if (diagonal_re) begin
      offset = offset - (RACC_W + 1)'(RACC_ONE);
    end
    pull = (RACC_W + 1)'(0);
    if (leak != '0) begin
      pull = offset >>> leak;
    end
    total = NEXT_W'(value) + NEXT_W'(change) - NEXT_W'(pull);
    if (total > RACC_MAX) begin
      return RACC_MAX[RACC_W-1:0];
    end else if (total < RACC_MIN) begin
      return RACC_MIN[RACC_W-1:0];
    end
    return total[RACC_W-1:0];
  endfunction

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      for (int p = 0; p < 2; p++) begin
        acc_next[q][p].re = acc_step(acc[q][p].re, q == p, delta[q][p][0], leak_q);
        acc_next[q][p].im = acc_step(acc[q][p].im, 1'b0, delta[q][p][1], leak_q);
      end
    end
  end

  function automatic cracc_t [1:0][1:0] acc_identity();
    cracc_t [1:0][1:0] value;
    value          = '0;
    value[0][0].re = RACC_ONE;
    value[1][1].re = RACC_ONE;
    return value;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= acc_identity();
    end else if (to_identity) begin
      acc <= acc_identity();
    end else if (adapt) begin
      acc <= acc_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage d + 10: applied rotator
  // ---------------------------------------------------------------------------
  function automatic logic signed [ROT_W-1:0] rot_round(input racc_t value);
    logic signed [RACC_W:0] rounded;
    rounded = ((RACC_W + 1)'(value) + ROT_HALF) >>> ROUND_SHIFT;
    if (rounded > ROT_MAX) begin
      return ROT_MAX[ROT_W-1:0];
    end else if (rounded < ROT_MIN) begin
      return ROT_MIN[ROT_W-1:0];
    end
    return rounded[ROT_W-1:0];
  endfunction

  osd_rot_mat_t rot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_q <= rot_identity();
    end else if (to_identity) begin
      rot_q <= rot_identity();
    end else begin
      for (int q = 0; q < 2; q++) begin
        for (int p = 0; p < 2; p++) begin
          rot_q[q][p].re <= rot_round(acc[q][p].re);
          rot_q[q][p].im <= rot_round(acc[q][p].im);
        end
      end
    end
  end

  assign rot = rot_q;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  initial begin
    assert (DEPTH >= LOOKAHEAD + CPR_LAT + 1 && DEPTH <= 128)
    else $fatal(1, "osd_mimo_rot_upd: pairing depth %0d out of range", DEPTH);
    assert (ROUND_SHIFT >= 1)
    else $fatal(1, "osd_mimo_rot_upd: accumulator narrower than the rotator");
    assert (CENTRE >= ROT_SPAN && CENTRE + ROT_SPAN < NTAPS)
    else $fatal(1, "osd_mimo_rot_upd: gradient taps outside the filter");
    // the tap sum of stage d + 7 has two adder levels
    assert (ROT_TAPS <= 4)
    else $fatal(1, "osd_mimo_rot_upd: %0d gradient taps", ROT_TAPS);
  end

  // Identity from every entry to CMA until the first update
  logic at_identity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_identity <= 1'b1;
    end else if (to_identity) begin
      at_identity <= 1'b1;
    end else if (adapt) begin
      at_identity <= 1'b0;
    end
  end

  a_identity_until_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    at_identity |-> rot_q == rot_identity() && acc == acc_identity());

  // Only this lane's own paired updates, a clear or an entry to CMA move R
  a_rot_moves_on_update :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 $changed(
      rot_q
  ) |-> $past(
      adapt || to_identity, 2
  ) || $past(
      to_identity, 1
  ));

  a_acc_moves_on_update :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $changed(
      acc
  ) |-> $past(
      adapt || to_identity, 1
  ));

  a_update_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
    adapt |-> (ctl.state == LOCK_SYNC || ctl.state == LOCK_TRACK) && $past(
      step_q != '0
  ));

  a_update_needs_pair :
  assert property (@(posedge clk) disable iff (!rst_n) adapt |-> $past(paired, 8));

  // A read never meets a write of the same entry
  a_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !(wr_en && wr_addr == rd_addr));

  // The raw picks reach the equalized beat that they belong to
  logic [PICK_LAT:1][BEAT_IDX_W-1:0] idx_line;

  always_ff @(posedge clk) begin
    idx_line[1] <= tr_beat.tag.beat_idx;
    for (int s = 2; s <= PICK_LAT; s++) begin
      idx_line[s] <= idx_line[s-1];
    end
  end

  a_picks_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    eq_beat.valid |-> idx_line[PICK_LAT] == eq_beat.tag.beat_idx);
`endif

endmodule
