// =============================================================================
// osd_acq_hdr.sv : header search lane of one context
// =============================================================================

module osd_acq_hdr
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
    parameter type      cpr_beat_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Matches needed of 64
    input logic [HDR_COUNT_W-1:0] sync_thresh,

    // Only the state, clear, cma_entry, search_hold, tag and quadrants are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  osd_ctx_ctl_t ctl,
    input  cpr_beat_t    cpr_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    // Acquisition-word writes of the context, from osd_tr
    input logic [NCO_EPOCH_W-1:0] nco_epoch,

    output osd_sync_t       sync,
    output logic      [1:0] shift,
    output logic            sf_miss
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned P = CFG.p;
  localparam int unsigned HDR_LEN = osd_frame_pkg::HDR_SYMBOLS;
  localparam int unsigned WIN_LEN = HDR_LEN + 1 + P;
  localparam int unsigned NUM_STARTS = P + 2;
  localparam int unsigned HDR_BEATS = HDR_LEN / P;
  localparam int unsigned FILL_BEATS = HDR_BEATS + 2;
  localparam int unsigned SF_BEATS = SF_SYMBOLS / P;
  localparam int unsigned MISS_BEATS = SF_BEATS + HDR_BEATS + 1;
  localparam int unsigned MARK_STAGES = 6;
  localparam int unsigned COUNT_W = $clog2(HDR_LEN + 1);
  localparam int unsigned SCORE_W = COUNT_W + 1;
  localparam int unsigned MISS_W = $clog2(MISS_BEATS + 1);
  localparam int unsigned FILL_W = $clog2(FILL_BEATS + 1);
  localparam int unsigned NUM_HYP = 2 * P;
  localparam int unsigned HYP_PAD = 1 << $clog2(NUM_HYP);
  localparam int unsigned HYP_W = $clog2(HYP_PAD);

  typedef logic [1:0] angle_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SCORE_W-1:0] score_t;

  typedef struct packed {
    logic valid;
    score_t score;
    logic [HYP_W-1:0] index;
  } hyp_t;

  // ---------------------------------------------------------------------------
  // Angle index of a quadrant code, quarter turns from the first quadrant
  // ---------------------------------------------------------------------------
  function automatic angle_t angle(input logic [1:0] code);
    return {code[0], code[1] ^ code[0]};
  endfunction

  // Left operand wins ties, so a tree in list order keeps the first best
  function automatic hyp_t pick(input hyp_t left, input hyp_t right);
    if (right.valid && (!left.valid || right.score > left.score)) begin
      return right;
    end
    return left;
  endfunction

  // ---------------------------------------------------------------------------
  // Search control
  // ---------------------------------------------------------------------------
  logic                   in_search_q;
  logic [NCO_EPOCH_W-1:0] epoch_q;
  logic                   current;
  logic                   done_q;
  logic                   restart;
  logic                   active;
  logic                   flush;
  logic                   accept;
  logic                   report;
  logic                   fire;
  logic                   fire_sync;
  logic [     FILL_W-1:0] fill_q;
  logic [     MISS_W-1:0] miss_q;
  logic [     MISS_W-1:0] miss_next;
  logic                   mark_in;
  logic [  MARK_STAGES:1] mark_q;

  // A new acquisition word restarts an open search, so that neither the
  // window nor the miss count holds beats of two words
  assign current = cpr_beat.tag.nco_epoch == nco_epoch;
  assign restart = (ctl.state == LOCK_SYNC) && !ctl.search_hold &&
                   (!in_search_q || (!done_q && nco_epoch != epoch_q));
  assign active  = (ctl.state == LOCK_SYNC) && !ctl.clear && !ctl.cma_entry && !ctl.search_hold &&
                   (restart || !done_q);
  assign flush = !active || restart;
  assign accept = active && cpr_beat.valid && current;
  assign report = sync.valid || (shift != 2'b00);

  // The last beat of a miss period is marked, and its pulse waits for that
  // beat's own evaluation, so a header straddling the period end still counts
  always_comb begin
    miss_next = (restart ? '0 : miss_q) + MISS_W'(accept);
    mark_in   = !(report && !restart) && (miss_next == MISS_W'(MISS_BEATS));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_search_q <= 1'b0;
      epoch_q     <= '0;
      done_q      <= 1'b0;
      fill_q      <= '0;
      miss_q      <= '0;
    end else begin
      in_search_q <= (ctl.state == LOCK_SYNC) && !ctl.clear && !ctl.cma_entry && !ctl.search_hold;
      epoch_q     <= nco_epoch;

      if (!active) begin
        done_q <= done_q && (ctl.state == LOCK_SYNC) && !ctl.clear && !ctl.cma_entry;
      end else if (restart) begin
        done_q <= 1'b0;
      end
      if (fire_sync) begin
        done_q <= 1'b1;
      end

      if (restart) begin
        fill_q <= FILL_W'(accept);
      end else if (accept && fill_q != FILL_W'(FILL_BEATS)) begin
        fill_q <= fill_q + 1'b1;
      end

      if ((report && !restart) || mark_in) begin
        miss_q <= '0;
      end else begin
        miss_q <= miss_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol windows, position 0 oldest
  // ---------------------------------------------------------------------------
  angle_t [           1:0][WIN_LEN-1:0] win_q;
  logic                                 v1_q;
  logic   [BEAT_IDX_W-1:0]              beat1_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      for (int n = 0; n < WIN_LEN - P; n++) begin
        win_q[0][n] <= win_q[0][n+P];
        win_q[1][n] <= win_q[1][n+P];
      end
      for (int i = 0; i < P; i++) begin
        win_q[0][WIN_LEN-P+i] <= angle(cpr_beat.quad_x[i]);
        win_q[1][WIN_LEN-P+i] <= angle(cpr_beat.quad_y[i]);
      end
      beat1_q <= (cpr_beat.tag.beat_idx - BEAT_IDX_W'(HDR_BEATS)) & BEAT_IDX_W'(SF_BEATS - 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_q <= 1'b0;
    end else begin
      v1_q <= accept && ((restart ? FILL_W'(0) : fill_q) + 1'b1 >= FILL_W'(FILL_BEATS));
    end
  end

  // ---------------------------------------------------------------------------
  // Group counts of eight header symbols, then match counts
  // ---------------------------------------------------------------------------
  count_t                  cnt_q   [2][2][NUM_STARTS][4];
  logic                    v2_q;
  logic                    v3_q;
  logic   [BEAT_IDX_W-1:0] beat2_q;
  logic   [BEAT_IDX_W-1:0] beat3_q;

  for (genvar o = 0; o < 2; o++) begin : g_out
    logic [WIN_LEN-1:0][3:0] decoded;

    for (genvar n = 0; n < WIN_LEN; n++) begin : g_decode
      for (genvar v = 0; v < 4; v++) begin : g_value
        assign decoded[n][v] = (win_q[o][n] == angle_t'(v));
      end
    end

    for (genvar j = 0; j < NUM_STARTS; j++) begin : g_start
      count_t [1:0][3:0] count;

      osd_acq_corr u_corr (
          .clk  (clk),
          .win  (decoded[j+HDR_LEN-1:j]),
          .count(count)
      );

      for (genvar h = 0; h < 2; h++) begin : g_pol
        for (genvar r = 0; r < 4; r++) begin : g_rot
          assign cnt_q[o][h][j][r] = count[h][r];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    beat2_q <= beat1_q;
    beat3_q <= beat2_q;
  end

  // ---------------------------------------------------------------------------
  // Passing starts, at most one rotation each
  // ---------------------------------------------------------------------------
  logic                    pass_q  [2][2][NUM_STARTS];
  logic   [           1:0] rot_q   [2][2][NUM_STARTS];
  count_t                  best_q  [2][2][NUM_STARTS];
  logic                    v4_q;
  logic   [BEAT_IDX_W-1:0] beat4_q;

  always_ff @(posedge clk) begin
    for (int o = 0; o < 2; o++) begin
      for (int h = 0; h < 2; h++) begin
        for (int j = 0; j < NUM_STARTS; j++) begin
          pass_q[o][h][j] <= 1'b0;
          rot_q[o][h][j]  <= '0;
          best_q[o][h][j] <= '0;
          for (int r = 0; r < 4; r++) begin
            if (cnt_q[o][h][j][r] >= count_t'(sync_thresh)) begin
              pass_q[o][h][j] <= 1'b1;
              rot_q[o][h][j]  <= 2'(r);
              best_q[o][h][j] <= cnt_q[o][h][j][r];
            end
          end
        end
      end
    end
    beat4_q <= beat3_q;
  end

  // ---------------------------------------------------------------------------
  // Best hypothesis per row delay, k then swap order
  // ---------------------------------------------------------------------------
  hyp_t                  level   [3] [HYP_PAD];
  hyp_t                  row_q   [3];
  logic [           1:0] rotx_q  [2] [      P];
  logic [           1:0] roty_q  [3] [      2] [P];
  logic                  v5_q;
  logic [BEAT_IDX_W-1:0] beat5_q;

  // Row delay index e: 0 none, 1 Y one symbol early, 2 Y one symbol late
  function automatic int unsigned ystart(input int unsigned e, input int unsigned k);
    return (e == 0) ? 1 + k : ((e == 1) ? k : 2 + k);
  endfunction

  always_comb begin
    for (int e = 0; e < 3; e++) begin
      for (int n = 0; n < HYP_PAD; n++) begin
        level[e][n] = '0;
      end
      for (int k = 0; k < P; k++) begin
        for (int s = 0; s < 2; s++) begin
          level[e][2*k+s].valid = pass_q[s][0][1+k] && pass_q[1-s][1][ystart(e, k)];
          level[e][2*k+s].score = score_t'(best_q[s][0][1+k]) +
              score_t'(best_q[1-s][1][ystart(e, k)]);
          level[e][2*k+s].index = HYP_W'(2 * k + s);
        end
      end
      for (int width = HYP_PAD / 2; width >= 1; width = width / 2) begin
        for (int n = 0; n < width; n++) begin
          level[e][n] = pick(level[e][2*n], level[e][2*n+1]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < 3; e++) begin
      row_q[e] <= level[e][0];
      for (int k = 0; k < P; k++) begin
        for (int s = 0; s < 2; s++) begin
          roty_q[e][s][k] <= rot_q[1-s][1][ystart(e, k)];
        end
      end
    end
    for (int k = 0; k < P; k++) begin
      for (int s = 0; s < 2; s++) begin
        rotx_q[s][k] <= rot_q[s][0][1+k];
      end
    end
    beat5_q <= beat4_q;
  end

  // ---------------------------------------------------------------------------
  // Best row delay, order 0, -1, +1
  // ---------------------------------------------------------------------------
  hyp_t                  best;
  logic [           1:0] best_e;
  logic [     HYP_W-2:0] best_k;
  logic                  best_s;
  logic                  hit6_q;
  logic [     HYP_W-1:0] index6_q;
  logic [           1:0] e6_q;
  logic [           1:0] quadx6_q;
  logic [           1:0] quady6_q;
  logic                  v6_q;
  logic [BEAT_IDX_W-1:0] beat6_q;

  always_comb begin
    best   = row_q[0];
    best_e = 2'd0;
    for (int e = 1; e < 3; e++) begin
      if (row_q[e].valid && (!best.valid || row_q[e].score > best.score)) begin
        best   = row_q[e];
        best_e = 2'(e);
      end
    end
    best_k = best.index[HYP_W-1:1];
    best_s = best.index[0];
  end

  always_ff @(posedge clk) begin
    hit6_q   <= best.valid;
    index6_q <= best.index;
    e6_q     <= best_e;
    quadx6_q <= rotx_q[best_s][best_k];
    quady6_q <= roty_q[best_e][best_s][best_k];
    beat6_q  <= beat5_q;
  end

  // ---------------------------------------------------------------------------
  // Valid bits, dropped when the search ends or restarts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_q <= 1'b0;
      v3_q <= 1'b0;
      v4_q <= 1'b0;
      v5_q <= 1'b0;
      v6_q <= 1'b0;
    end else begin
      v2_q <= v1_q && !flush;
      v3_q <= v2_q && !flush;
      v4_q <= v3_q && !flush;
      v5_q <= v4_q && !flush;
      v6_q <= v5_q && !flush;
    end
  end

  // Miss marks travel beside the valid bits and die at a report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q  <= '0;
      sf_miss <= 1'b0;
    end else begin
      mark_q[1] <= mark_in;
      for (int k = 2; k <= MARK_STAGES; k++) begin
        mark_q[k] <= mark_q[k-1] && !flush && !report;
      end
      sf_miss <= mark_q[MARK_STAGES] && !flush && !report && !fire;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign fire      = v6_q && !flush && hit6_q;
  assign fire_sync = fire && (e6_q == 2'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync  <= '0;
      shift <= '0;
    end else begin
      sync.valid <= 1'b0;
      shift      <= '0;
      if (fire) begin
        case (e6_q)
          2'd0: begin
            sync.valid    <= 1'b1;
            sync.beat_idx <= beat6_q;
            sync.offset   <= 3'(index6_q >> 1);
            sync.swap     <= index6_q[0];
            sync.quad_x   <= quadx6_q;
            sync.quad_y   <= quady6_q;
          end
          2'd1: shift <= index6_q[0] ? 2'b01 : 2'b10;
          default: shift <= index6_q[0] ? 2'b10 : 2'b01;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_sync_in_sync;
    @(posedge clk) disable iff (!rst_n) (sync.valid || shift != 2'b00) |-> $past(
        ctl.state == LOCK_SYNC
    );
  endproperty
  a_sync_in_sync :
  assert property (p_sync_in_sync);

  property p_one_report;
    @(posedge clk) disable iff (!rst_n) !(sync.valid && shift != 2'b00);
  endproperty
  a_one_report :
  assert property (p_one_report);

  property p_shift_one_row;
    @(posedge clk) disable iff (!rst_n) shift != 2'b11;
  endproperty
  a_shift_one_row :
  assert property (p_shift_one_row);

  property p_done_silent;
    @(posedge clk) disable iff (!rst_n) sync.valid |=> !sync.valid;
  endproperty
  a_done_silent :
  assert property (p_done_silent);

  logic [NCO_EPOCH_W-1:0] chk_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_epoch_q <= '0;
    end else if (accept) begin
      chk_epoch_q <= cpr_beat.tag.nco_epoch;
    end
  end

  property p_one_epoch;
    @(posedge clk) disable iff (!rst_n)
    (accept && !restart && fill_q != '0) |-> cpr_beat.tag.nco_epoch == chk_epoch_q;
  endproperty
  a_one_epoch :
  assert property (p_one_epoch);

  property p_hold_silent;
    @(posedge clk) disable iff (!rst_n)
    ctl.search_hold |=> !sync.valid && (shift == 2'b00) && !sf_miss;
  endproperty
  a_hold_silent :
  assert property (p_hold_silent);

  property p_miss_alone;
    @(posedge clk) disable iff (!rst_n) sf_miss |-> !report;
  endproperty
  a_miss_alone :
  assert property (p_miss_alone);
`endif

endmodule
