// =============================================================================
// osd_ctx_fsm.sv : lock state machine of one context
// =============================================================================

module osd_ctx_fsm
  import osd_pkg::*;
#(
    parameter osd_cfg_t    CFG = OSD_CFG_DEFAULT,
    parameter int unsigned CTX = 0
) (
    input logic clk,
    input logic rst_n,

    // Only the acquisition and backoff fields and a few context fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_glb_cfg_t glb_cfg,
    input osd_ctx_cfg_t ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         reset_req,
    input logic         round_tick,

    // Events, reports and frame sync are read in part
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_lane_evt_t       evt,
    input osd_upd_rpt_t        rpt,
    input osd_foe_rsp_t        foe_rsp,
    input osd_sync_t           sync,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                hdr_sf_miss,
    input logic          [1:0] hdr_shift,
    input logic                sing_done,
    input logic                sing_flag,

    output osd_ctx_ctl_t             ctl,
    output osd_cmd_t                 cmd,
    output logic                     foe_req,
    output logic                     sing_check,
    output osd_ctx_cnt_t             cnt,
    output logic                     lol,
    output logic         [NCO_W-1:0] foe_word
);

  localparam int unsigned UPD_W = 13;
  localparam int unsigned RUN_W = 4;
  localparam int unsigned ACQ_W = 16;
  localparam int unsigned BOFF_W = 24;
  localparam logic [NCO_W-1:0] QUARTER_RATE = NCO_W'(1) << 29;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  typedef struct packed {
    osd_lock_e         state;
    logic              en;
    logic              clear_pend;
    logic              clear;
    logic              cma_entry;
    logic              parity_flip;
    logic              win_start;
    logic              search_hold;
    logic              init;
    logic              orth;
    logic [1:0]        shift_row;
    logic              apply_freq;
    logic [NCO_W-1:0]  freq;
    logic              foe_req;
    logic              sing_check;
    logic              sing_wait;
    logic [UPD_W-1:0]  settle;
    logic              spread_done;
    logic              foe_got;
    logic              edge_flag;
    logic              edge_used;
    logic [UPD_W-1:0]  rde_count;
    logic [UPD_W-1:0]  dd_count;
    logic [1:0]        miss_count;
    logic              framed;
    logic              win_run;
    logic [RUN_W-1:0]  hdr_run;
    logic [RUN_W-1:0]  snr_run;
    logic [ACQ_W-1:0]  acq_rounds;
    logic [3:0]        k;
    logic [BOFF_W-1:0] backoff;
    osd_ctx_cnt_t      cnt;
    logic [NCO_W-1:0]  foe_word;
  } fsm_t;

  fsm_t      q;
  fsm_t      d;
  osd_mode_e mode;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [CNT_W-1:0] sat_inc(input logic [CNT_W-1:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  function automatic logic [UPD_W-1:0] sat_add(input logic [UPD_W-1:0] value,
                                               input logic [7:0] step);
    logic [UPD_W:0] sum;
    sum = {1'b0, value} + (UPD_W + 1)'(step);
    return sum[UPD_W] ? '1 : sum[UPD_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Engine mode
  // ---------------------------------------------------------------------------
  always_comb begin
    unique case (q.state)
      LOCK_CMA, LOCK_FOE: mode = MODE_CMA;
      LOCK_SYNC:
      mode = (ctx_cfg.mod16 && (q.rde_count < UPD_W'(ctx_cfg.rde_updates))) ? MODE_RDE : MODE_DD;
      LOCK_TRACK: mode = MODE_DD;
      default: mode = MODE_IDLE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  logic             clear_req;
  logic             pend_now;
  logic             issue;
  logic             go_cma;
  logic             go_fail;
  logic             go_track;
  logic             expire;
  logic [ACQ_W-1:0] acq_next;
  logic [UPD_W-1:0] settle_next;
  logic             below;
  logic             spread_due;
  logic [RUN_W-1:0] hdr_run_next;
  logic [RUN_W-1:0] snr_run_next;
  logic [RUN_W-1:0] run_limit;
  logic             lost;
  logic             own_rsp;
  logic [      3:0] k_next;

  assign clear_req = reset_req || (q.en && !ctx_cfg.enable && (q.state != LOCK_OFF));
  assign pend_now  = q.clear_pend || clear_req;
  assign issue     = pend_now && !evt.llr_open;
  assign own_rsp   = foe_rsp.valid && (32'(foe_rsp.ctx) == CTX);
  assign run_limit = (ctx_cfg.miss_limit == '0) ? RUN_W'(1) : ctx_cfg.miss_limit;
  assign below     = rpt.err_energy < ENERGY_W'(ctx_cfg.cma_thresh);
  assign k_next    = (q.k >= glb_cfg.backoff_limit) ? glb_cfg.backoff_limit : q.k + 1'b1;

  always_comb begin
    acq_next = (q.acq_rounds == '1) ? q.acq_rounds : q.acq_rounds + 1'b1;
    expire       = round_tick && (acq_next >= glb_cfg.acq_window) &&
                   ((q.state == LOCK_CMA) || (q.state == LOCK_FOE) || (q.state == LOCK_SYNC));
    settle_next = sat_add(q.settle, rpt.updates);
    spread_due = !q.spread_done && (settle_next >= UPD_W'(ctx_cfg.cma_updates >> 1));
    hdr_run_next = evt.hdr_miss ? q.hdr_run + 1'b1 : '0;
    snr_run_next = evt.snr_low ? q.snr_run + 1'b1 : '0;
    lost         = evt.buf_error || evt.wd_expired ||
                   (evt.sf_closed && ((hdr_run_next >= run_limit) || (snr_run_next >= run_limit)));
  end

  always_comb begin
    d             = q;
    d.en          = ctx_cfg.enable;
    d.clear       = 1'b0;
    d.cma_entry   = 1'b0;
    d.parity_flip = 1'b0;
    d.win_start   = 1'b0;
    d.search_hold = 1'b0;
    d.init        = 1'b0;
    d.orth        = 1'b0;
    d.shift_row   = 2'b00;
    d.apply_freq  = 1'b0;
    d.sing_check  = 1'b0;
    d.clear_pend  = pend_now && !issue;
    go_cma        = 1'b0;
    go_fail       = 1'b0;
    go_track      = 1'b0;

    // Per-state transitions
    unique case (q.state)
      LOCK_OFF: begin
        if (ctx_cfg.enable && (!q.en || q.clear) && !pend_now) begin
          go_cma = 1'b1;
        end
      end

      LOCK_CMA: begin
        if (expire) begin
          go_fail = 1'b1;
        end else if (q.sing_wait) begin
          if (sing_done) begin
            d.sing_wait = 1'b0;
            if (sing_flag) begin
              d.orth   = 1'b1;
              d.settle = '0;
            end else begin
              d.state   = LOCK_FOE;
              d.foe_req = 1'b1;
              d.foe_got = 1'b0;
            end
          end
        end else if (rpt.slot_done) begin
          if (below) begin
            d.settle = settle_next;
            if (spread_due) begin
              d.spread_done = 1'b1;
            end

            // Halfway with a row spread over taps, start again on the other parity
            if (spread_due && (rpt.spread != 2'b00)) begin
              d.settle      = '0;
              d.init        = 1'b1;
              d.parity_flip = 1'b1;
            end else if (settle_next >= UPD_W'(ctx_cfg.cma_updates)) begin
              d.sing_check = 1'b1;
              d.sing_wait  = 1'b1;
            end
          end else begin
            d.settle = '0;
          end
        end
      end

      LOCK_FOE: begin
        if (expire) begin
          go_fail = 1'b1;
        end else if (!q.foe_got) begin
          if (own_rsp) begin
            d.foe_req = 1'b0;
            if (foe_rsp.ok) begin
              d.foe_got    = 1'b1;
              d.apply_freq = 1'b1;
              d.freq       = foe_rsp.freq;
              d.foe_word   = foe_rsp.freq;
              d.edge_flag  = foe_rsp.at_edge;
            end else begin
              go_fail = 1'b1;
            end
          end
        end else if (rpt.freq_done) begin
          d.state      = LOCK_SYNC;
          d.rde_count  = '0;
          d.dd_count   = '0;
          d.miss_count = '0;
          d.framed     = 1'b0;
          d.win_run    = 1'b0;
        end
      end

      LOCK_SYNC: begin
        if (expire) begin
          go_fail = 1'b1;
        end else if (evt.buf_error) begin
          // The flush dropped samples, so the frame position found so far is stale
          go_fail = 1'b1;
        end else begin
          if (rpt.slot_done) begin
            if (mode == MODE_RDE) begin
              d.rde_count = sat_add(q.rde_count, rpt.updates);
            end else begin
              d.dd_count = sat_add(q.dd_count, rpt.updates);
            end
          end

          // A search result found before the retry word lands belongs to the old word
          if (q.search_hold) begin
            d.search_hold = !rpt.freq_done;
          end else begin
            if (sync.valid) begin
              d.framed = 1'b1;
            end

            // Polarizations one symbol apart
            if (!q.framed && hdr_shift != 2'b00) begin
              d.shift_row = hdr_shift;
            end

            // Header search misses before frame lock
            if (!q.framed && hdr_sf_miss && !sync.valid) begin
              if (q.edge_flag && !q.edge_used) begin
                d.apply_freq = 1'b1;
                d.freq = q.foe_word[NCO_W-1] ? q.foe_word + QUARTER_RATE : q.foe_word - QUARTER_RATE;
                d.foe_word = d.freq;
                d.edge_used = 1'b1;
                d.miss_count = '0;
                d.search_hold = 1'b1;
              end else if (q.miss_count >= 2'd1) begin
                go_fail = 1'b1;
              end else begin
                d.miss_count = q.miss_count + 1'b1;
              end
            end
          end

          // Short SNR window
          if (q.win_run) begin
            if (evt.snr_win_done) begin
              if (evt.snr_win_pass) begin
                go_track = 1'b1;
              end else begin
                d.win_start = 1'b1;
              end
            end
          end else if (q.framed && (mode == MODE_DD) &&
                       (q.dd_count >= UPD_W'(ctx_cfg.dd_updates))) begin
            d.win_start = 1'b1;
            d.win_run   = 1'b1;
          end

          if (go_fail) begin
            go_track = 1'b0;
          end
        end
      end

      LOCK_TRACK: begin
        if (evt.sf_closed) begin
          d.hdr_run = hdr_run_next;
          d.snr_run = snr_run_next;
        end
        if (lost) begin
          d.cnt.lol_count = sat_inc(q.cnt.lol_count);
          go_cma          = 1'b1;
        end
      end

      LOCK_BACKOFF: begin
        if (round_tick) begin
          if (q.backoff <= BOFF_W'(1)) begin
            go_cma = 1'b1;
          end else begin
            d.backoff = q.backoff - 1'b1;
          end
        end
      end

      default: begin
        d.state = LOCK_OFF;
      end
    endcase

    if (round_tick) begin
      d.acq_rounds = acq_next;
    end

    // Entries
    if (go_fail) begin
      d.state        = LOCK_BACKOFF;
      d.foe_req      = 1'b0;
      d.sing_wait    = 1'b0;
      d.win_start    = 1'b0;
      d.apply_freq   = 1'b0;
      d.sing_check   = 1'b0;
      d.k            = k_next;
      d.backoff      = BOFF_W'(glb_cfg.backoff_base) << k_next;
      d.cnt.failures = sat_inc(q.cnt.failures);
    end else if (go_track) begin
      d.state          = LOCK_TRACK;
      d.win_start      = 1'b0;
      d.win_run        = 1'b0;
      d.k              = '0;
      d.hdr_run        = '0;
      d.snr_run        = '0;
      d.cnt.lock_count = sat_inc(q.cnt.lock_count);
    end else if (go_cma) begin
      d.state        = LOCK_CMA;
      d.cma_entry    = 1'b1;
      d.init         = 1'b1;
      d.settle       = '0;
      d.spread_done  = 1'b0;
      d.sing_wait    = 1'b0;
      d.foe_req      = 1'b0;
      d.foe_got      = 1'b0;
      d.edge_flag    = 1'b0;
      d.edge_used    = 1'b0;
      d.framed       = 1'b0;
      d.win_run      = 1'b0;
      d.acq_rounds   = '0;
      d.cnt.attempts = sat_inc(q.cnt.attempts);
    end

    // Clear wins over every transition
    if (issue) begin
      d          = '0;
      d.state    = LOCK_OFF;
      d.en       = ctx_cfg.enable;
      d.clear    = 1'b1;
      d.foe_word = q.foe_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q       <= '0;
      q.state <= LOCK_OFF;
    end else begin
      q <= d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    ctl               = '0;
    ctl.state         = q.state;
    ctl.mode          = mode;
    ctl.clear         = q.clear;
    ctl.clear_pending = pend_now;
    ctl.cma_entry     = q.cma_entry;
    ctl.parity_flip   = q.parity_flip;
    ctl.snr_win_start = q.win_start;
    ctl.search_hold   = q.search_hold;
    ctl.lol           = lol;

    cmd               = '0;
    cmd.init          = q.init;
    cmd.orth          = q.orth;
    cmd.shift_row     = q.shift_row;
    cmd.apply_freq    = q.apply_freq;
    cmd.freq          = q.freq;
  end

  assign foe_req    = q.foe_req;
  assign sing_check = q.sing_check;
  assign cnt        = q.cnt;
  assign foe_word   = q.foe_word;

  // Counted loss of lock, also with the counter saturated
  assign lol        = (q.state == LOCK_TRACK) && lost && !issue;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (CTX < CFG.nsc)
    else $fatal(1, "context index out of range");
  end

  // OFF is entered only through the context's own clear
  a_off_by_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (q.state == LOCK_OFF) && ($past(
      q.state
  ) != LOCK_OFF) |-> q.clear);

  // a clear follows only the context's own request
  a_clear_own :
  assert property (@(posedge clk) disable iff (!rst_n) q.clear |-> $past(pend_now));

  // a pending clear goes out as soon as no superframe is being sent
  a_clear_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl.clear_pending && !evt.llr_open |=> q.clear);

  a_clear_only_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) q.clear |-> $past(
      ctl.clear_pending && !evt.llr_open
  ));

  a_foe_req_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    foe_req |-> (q.state == LOCK_FOE) && !q.clear);

  a_pulses_one_hot_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    q.cma_entry |-> (q.state == LOCK_CMA) && q.init);

  // every counted loss of lock is an event, and every event counts
  logic [CNT_W-1:0] lol_count_q;
  logic             lol_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lol_count_q <= '0;
      lol_q       <= 1'b0;
    end else begin
      lol_count_q <= cnt.lol_count;
      lol_q       <= lol;
    end
  end

  a_lol_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    !lol_q || (cnt.lol_count != lol_count_q) || (cnt.lol_count == '1));

  a_lol_count_by_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cnt.lol_count == lol_count_q) || lol_q || q.clear);

  // A parity restart is a pulse in CMA with its init, once per entry to CMA
  logic restarted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restarted_q <= 1'b0;
    end else if (q.cma_entry || q.clear) begin
      restarted_q <= 1'b0;
    end else if (q.parity_flip) begin
      restarted_q <= 1'b1;
    end
  end

  a_flip_in_cma :
  assert property (@(posedge clk) disable iff (!rst_n)
    q.parity_flip |-> (q.state == LOCK_CMA) && q.init && !q.cma_entry && !q.clear);

  a_flip_once :
  assert property (@(posedge clk) disable iff (!rst_n) q.parity_flip |-> !restarted_q);

  a_flip_after_spread :
  assert property (@(posedge clk) disable iff (!rst_n) q.parity_flip |-> $past(
      rpt.slot_done && (rpt.spread != 2'b00) && (q.state == LOCK_CMA)
  ));

  a_flip_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
    q.parity_flip |-> q.spread_done && (q.settle == '0) && !q.sing_wait);

  // the search hold of an edge retry lasts only in SYNC before frame lock
  a_hold_in_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
    q.search_hold |-> (q.state == LOCK_SYNC) && !q.framed && q.edge_used);

  a_known_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    q.state inside {LOCK_OFF, LOCK_CMA, LOCK_FOE, LOCK_SYNC, LOCK_TRACK, LOCK_BACKOFF});
`endif

endmodule
