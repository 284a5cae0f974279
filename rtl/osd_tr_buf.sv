// =============================================================================
// osd_tr_buf.sv : elastic buffer, beat decision and frame slip
// =============================================================================

module osd_tr_buf
  import osd_pkg::*;
#(
    parameter osd_cfg_t    CFG        = OSD_CFG_DEFAULT,
    parameter type         rot_beat_t = logic,
    parameter type         win_beat_t = logic,
    parameter int unsigned DELTA_W    = 17
) (
    input logic clk,
    input logic rst_n,

    // Control
    input logic                         active,
    input logic                         clear,
    input logic                         cma_entry,
    input logic        [           4:0] cent_kp,
    input logic                         cent_valid,
    input logic signed [    CENT_W-1:0] centroid,
    input logic                         sync_valid,
    // Indices stay below 8192/P, so the top bits are zero for P above 2
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        [BEAT_IDX_W-1:0] sync_beat_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [           2:0] sync_offset,
    input logic signed [   DELTA_W-1:0] delta,

    // Beats
    input  rot_beat_t rot_beat,
    output win_beat_t win_beat,

    // Status
    output logic framed,
    output logic buf_error
);

  localparam int unsigned NS = 2 * CFG.p;
  localparam int unsigned LOG_NS = $clog2(NS);
  localparam int unsigned NW = NS + 4;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned DEPTH = SLOTS * NS;
  localparam int unsigned LOG_D = $clog2(DEPTH);
  localparam int unsigned NBEATS = SF_SYMBOLS / CFG.p;
  localparam int unsigned LOG_N = $clog2(NBEATS);
  localparam int unsigned FILL_W = LOG_D + 3;
  localparam int unsigned MU_W = 21;
  localparam int unsigned KICK_W = 21;
  localparam int unsigned ADV_W = 24;
  localparam int unsigned CENT_SH = 15;
  localparam int unsigned KSUM_W = CENT_W + CENT_SH + 2;
  localparam int signed KICK_MAX = 1 << 19;

  typedef logic signed [FILL_W-1:0] fill_t;
  typedef logic signed [ADV_W-1:0] adv_t;
  typedef logic signed [KSUM_W-1:0] ksum_t;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  osd_smp_t                   mem_x     [DEPTH];
  osd_smp_t                   mem_y     [DEPTH];
  logic     [NCO_EPOCH_W-1:0] slot_epoch[SLOTS];
  logic     [            1:0] wr_slot_q;
  logic                       write;

  assign write = rot_beat.valid && active;

  always_ff @(posedge clk) begin
    if (write) begin
      for (int k = 0; k < NS; k++) begin
        mem_x[int'(wr_slot_q)*NS+k] <= rot_beat.x[k];
        mem_y[int'(wr_slot_q)*NS+k] <= rot_beat.y[k];
      end
      slot_epoch[wr_slot_q] <= rot_beat.epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // Window from three slots
  // ---------------------------------------------------------------------------
  logic     [ LOG_D-1:0] rd_q;
  logic     [       1:0] rd_slot;
  logic     [LOG_NS-1:0] rd_offset;
  osd_smp_t              triple_x  [3*NS];
  osd_smp_t              triple_y  [3*NS];
  osd_smp_t              window_x  [  NW];
  osd_smp_t              window_y  [  NW];

  assign rd_slot   = rd_q[LOG_D-1-:2];
  assign rd_offset = rd_q[LOG_NS-1:0];

  always_comb begin
    for (int j = 0; j < 3 * NS; j++) begin
      logic [1:0] slot;
      slot        = rd_slot + 2'(j / NS);
      triple_x[j] = mem_x[int'(slot)*NS+j%NS];
      triple_y[j] = mem_y[int'(slot)*NS+j%NS];
    end
    for (int j = 0; j < NW; j++) begin
      window_x[j] = triple_x[int'(rd_offset)+j];
      window_y[j] = triple_y[int'(rd_offset)+j];
    end
  end

  // ---------------------------------------------------------------------------
  // Decision and timing advance
  // ---------------------------------------------------------------------------
  fill_t                    fill_q;
  logic        [  MU_W-1:0] mu_q;
  logic signed [KICK_W-1:0] kick_q;
  logic                     emit;
  adv_t                     advance;
  logic signed [       1:0] carry;
  fill_t                    consume;
  logic                     slip;
  fill_t                    drop;
  fill_t                    fill_raw;
  logic                     overflow;

  assign emit = active && (fill_q >= fill_t'(NS + 4));
  assign advance = adv_t'(mu_q) + (adv_t'(delta) <<< LOG_NS) + adv_t'(kick_q);
  assign carry = advance[ADV_W-1] ? -2'sd1 : (advance[MU_W] ? 2'sd1 : 2'sd0);
  assign consume = fill_t'(NS) + fill_t'(carry);
  assign slip = active && sync_valid;
  assign drop = fill_t'({sync_offset, 1'b0});
  assign fill_raw = fill_q + (write ? fill_t'(NS) : '0) - (emit ? consume : '0) -
                    (slip ? drop : '0);
  assign overflow = fill_raw > fill_t'(DEPTH);

  // ---------------------------------------------------------------------------
  // Centroid correction
  // ---------------------------------------------------------------------------
  ksum_t kick_new;
  ksum_t kick_sum;

  always_comb begin
    ksum_t scaled;
    scaled   = (ksum_t'(centroid) <<< CENT_SH) >>> cent_kp;
    kick_new = -scaled;
    kick_sum = (emit ? '0 : ksum_t'(kick_q)) + kick_new;
    if (kick_sum > ksum_t'(KICK_MAX)) begin
      kick_sum = ksum_t'(KICK_MAX);
    end else if (kick_sum < -ksum_t'(KICK_MAX)) begin
      kick_sum = -ksum_t'(KICK_MAX);
    end
  end

  // ---------------------------------------------------------------------------
  // Pointers, counter and frame lock
  // ---------------------------------------------------------------------------
  logic [LOG_N-1:0] count_q;
  logic             framed_q;
  logic             restart_q;
  logic             error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot_q <= '0;
      rd_q      <= '0;
      fill_q    <= '0;
      mu_q      <= '0;
      kick_q    <= '0;
      count_q   <= '0;
      framed_q  <= 1'b0;
      restart_q <= 1'b1;
      error_q   <= 1'b0;
    end else if (clear) begin
      wr_slot_q <= '0;
      rd_q      <= '0;
      fill_q    <= '0;
      mu_q      <= '0;
      kick_q    <= '0;
      count_q   <= '0;
      framed_q  <= 1'b0;
      restart_q <= 1'b1;
      error_q   <= 1'b0;
    end else begin
      error_q <= 1'b0;
      if (active) begin
        if (write) begin
          wr_slot_q <= wr_slot_q + 1'b1;
        end
        if (overflow) begin
          rd_q    <= LOG_D'({wr_slot_q + 2'(write), LOG_NS'(0)});
          fill_q  <= '0;
          error_q <= 1'b1;
        end else begin
          rd_q   <= rd_q + (emit ? LOG_D'(consume) : '0) + (slip ? LOG_D'(drop) : '0);
          fill_q <= fill_raw;
        end
        if (emit) begin
          mu_q <= advance[MU_W-1:0];
        end
        if (cent_valid) begin
          kick_q <= KICK_W'(kick_sum);
        end else if (emit) begin
          kick_q <= '0;
        end
        count_q <= count_q + LOG_N'(emit) - (slip ? sync_beat_idx[LOG_N-1:0] : '0);
        if (emit) begin
          restart_q <= 1'b0;
        end
        if (slip) begin
          restart_q <= 1'b1;
        end
      end else begin
        restart_q <= 1'b1;
      end
      if (cma_entry) begin
        framed_q <= 1'b0;
      end else if (slip) begin
        framed_q <= 1'b1;
      end
    end
  end

  assign framed    = framed_q;
  assign buf_error = error_q;

  // ---------------------------------------------------------------------------
  // Window register
  // ---------------------------------------------------------------------------
  logic                          win_valid_q;
  logic                          win_restart_q;
  logic        [      LOG_N-1:0] win_index_q;
  logic                          win_framed_q;
  logic        [NCO_EPOCH_W-1:0] win_epoch_q;
  logic        [       MU_W-1:0] win_mu_q;
  logic signed [    DELTA_W-1:0] win_delta_q;
  logic signed [    DELTA_W+1:0] win_delta3_q;
  osd_smp_t                      win_x_q       [NW];
  osd_smp_t                      win_y_q       [NW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= 1'b0;
    end else begin
      win_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      win_restart_q <= restart_q;
      win_index_q   <= count_q;
      win_framed_q  <= framed_q;
      win_epoch_q   <= slot_epoch[rd_slot];
      win_mu_q      <= mu_q;
      win_delta_q   <= delta;
      win_delta3_q  <= (DELTA_W + 2)'(delta) + ((DELTA_W + 2)'(delta) <<< 1);
      for (int j = 0; j < NW; j++) begin
        win_x_q[j] <= window_x[j];
        win_y_q[j] <= window_y[j];
      end
    end
  end

  always_comb begin
    win_beat          = '0;
    win_beat.valid    = win_valid_q;
    win_beat.restart  = win_restart_q;
    win_beat.beat_idx = BEAT_IDX_W'(win_index_q);
    win_beat.framed   = win_framed_q;
    win_beat.epoch    = win_epoch_q;
    win_beat.mu       = win_mu_q;
    win_beat.delta    = win_delta_q;
    win_beat.delta3   = win_delta3_q;
    for (int j = 0; j < NW; j++) begin
      win_beat.x[j] = win_x_q[j];
      win_beat.y[j] = win_y_q[j];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_fill_range;
    @(posedge clk) disable iff (!rst_n) (fill_q >= -fill_t'(DEPTH)) && (fill_q <= fill_t'(DEPTH));
  endproperty
  a_fill_range :
  assert property (p_fill_range);

  property p_pointers_agree;
    @(posedge clk) disable iff (!rst_n) LOG_D'({wr_slot_q, LOG_NS'(0)} - rd_q) == LOG_D'(fill_q);
  endproperty
  a_pointers_agree :
  assert property (p_pointers_agree);

  property p_emit_holds_window;
    @(posedge clk) disable iff (!rst_n) emit |-> fill_q >= fill_t'(NW);
  endproperty
  a_emit_holds_window :
  assert property (p_emit_holds_window);

  property p_consume_range;
    @(posedge clk) disable iff (!rst_n)
    emit |-> (advance >= -adv_t'(1 << MU_W)) && (advance < adv_t'(2 << MU_W));
  endproperty
  a_consume_range :
  assert property (p_consume_range);

  property p_overflow_flushed;
    @(posedge clk) disable iff (!rst_n) (active && overflow) |=> buf_error && (fill_q == '0);
  endproperty
  a_overflow_flushed :
  assert property (p_overflow_flushed);

  property p_error_only_on_overflow;
    @(posedge clk) disable iff (!rst_n) buf_error |-> $past(
        active && overflow
    );
  endproperty
  a_error_only_on_overflow :
  assert property (p_error_only_on_overflow);

  property p_kick_range;
    @(posedge clk) disable iff (!rst_n)
    (kick_q <= KICK_W'(KICK_MAX)) && (kick_q >= -KICK_W'(KICK_MAX));
  endproperty
  a_kick_range :
  assert property (p_kick_range);

  property p_framed_by_sync;
    @(posedge clk) disable iff (!rst_n) $rose(
        framed_q
    ) |-> $past(
        slip
    );
  endproperty
  a_framed_by_sync :
  assert property (p_framed_by_sync);
`endif

endmodule
