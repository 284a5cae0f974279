// =============================================================================
// osd_ctx_sched.sv : round counter and engine slot scheduler
// =============================================================================

module osd_ctx_sched
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Only the slot table and the caps are read
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_glb_cfg_t               glb_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input osd_lock_e    [CFG.nsc-1:0] state,
    input logic         [CFG.nsc-1:0] clear,

    output osd_sched_t sched,
    output logic       table_take,
    output logic       round_tick
);

  localparam int unsigned NSC = CFG.nsc;
  localparam int unsigned CYC_W = (CFG.slot_cycles > 1) ? $clog2(CFG.slot_cycles) : 1;
  localparam int unsigned LAST_CYC = CFG.slot_cycles - 1;
  localparam int unsigned TAKE_SLOT = ROUND_SLOTS - 1 - CFG.lead;
  localparam int unsigned ZERO_DECISION_SLOT = ROUND_SLOTS - CFG.lead;

  typedef struct packed {
    logic             valid;
    logic             reserved;
    logic             cleared;
    logic [CTX_W-1:0] owner;
  } pend_t;

  // ---------------------------------------------------------------------------
  // Round counter
  // ---------------------------------------------------------------------------
  logic [SLOT_W-1:0] slot_q;
  logic [ CYC_W-1:0] cyc_q;
  logic              first_cyc;
  logic              last_cyc;

  assign first_cyc = (cyc_q == '0);
  assign last_cyc  = (cyc_q == CYC_W'(LAST_CYC));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
      cyc_q  <= '0;
    end else if (last_cyc) begin
      slot_q <= slot_q + 1'b1;
      cyc_q  <= '0;
    end else begin
      cyc_q <= cyc_q + 1'b1;
    end
  end

  assign round_tick = first_cyc && (slot_q == '0);
  assign table_take = last_cyc && (slot_q == SLOT_W'(TAKE_SLOT));

  // ---------------------------------------------------------------------------
  // Eligibility
  // ---------------------------------------------------------------------------
  // Padded to MAX_NSC so that a context field can index them at any NSC
  logic [MAX_NSC-1:0] acquiring;
  logic [MAX_NSC-1:0] served_state;
  logic [MAX_NSC-1:0] tracking;
  logic [MAX_NSC-1:0] cleared_now;

  for (genvar c = 0; c < MAX_NSC; c++) begin : g_elig
    if (c < NSC) begin : g_used
      assign acquiring[c]   = (state[c] == LOCK_CMA) || (state[c] == LOCK_FOE) ||
                              (state[c] == LOCK_SYNC);
      assign tracking[c] = (state[c] == LOCK_TRACK);
      assign cleared_now[c] = clear[c];
    end else begin : g_unused
      assign acquiring[c]   = 1'b0;
      assign tracking[c]    = 1'b0;
      assign cleared_now[c] = 1'b0;
    end
    assign served_state[c] = acquiring[c] || tracking[c];
  end

  // ---------------------------------------------------------------------------
  // Active table and caps
  // ---------------------------------------------------------------------------
  osd_slot_entry_t [ROUND_SLOTS-1:0]            table_q;
  logic            [    MAX_NSC-1:0][CAP_W-1:0] cap_q;
  logic            [    MAX_NSC-1:0][CAP_W-1:0] spare_q;
  logic            [      CTX_W-1:0]            ptr_q;

  logic                                         decide;
  logic                                         zero_decision;
  logic            [     SLOT_W-1:0]            next_slot;
  osd_slot_entry_t                              entry;
  logic            [    MAX_NSC-1:0][CAP_W-1:0] cap_use;
  logic            [    MAX_NSC-1:0][CAP_W-1:0] spare_use;

  assign decide        = first_cyc;
  assign zero_decision = decide && (slot_q == SLOT_W'(ZERO_DECISION_SLOT));
  assign next_slot     = slot_q + SLOT_W'(CFG.lead);

  always_comb begin
    entry     = table_q[next_slot];
    cap_use   = cap_q;
    spare_use = spare_q;
    if (zero_decision) begin
      entry     = glb_cfg.slot_table[0];
      spare_use = '0;
      for (int c = 0; c < NSC; c++) begin
        cap_use[c] = glb_cfg.cap[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Owner decision
  // ---------------------------------------------------------------------------
  logic [MAX_NSC-1:0] spare_ok;
  logic               grant;
  logic [  CTX_W-1:0] grant_ctx;
  logic               dec_valid;
  logic [  CTX_W-1:0] dec_ctx;

  for (genvar c = 0; c < MAX_NSC; c++) begin : g_spare_ok
    if (c < NSC) begin : g_used
      assign spare_ok[c] = acquiring[c] && (spare_use[c] < cap_use[c]);
    end else begin : g_unused
      assign spare_ok[c] = 1'b0;
    end
  end

  // Round-robin from the pointer, NSC is at most four
  always_comb begin
    grant     = 1'b0;
    grant_ctx = '0;
    for (int unsigned k = 0; k < NSC; k++) begin
      logic [CTX_W:0] idx;
      idx = (CTX_W + 1)'(ptr_q) + (CTX_W + 1)'(k);
      if (32'(idx) >= NSC) begin
        idx = idx - (CTX_W + 1)'(NSC);
      end
      if (!grant && spare_ok[idx[CTX_W-1:0]]) begin
        grant     = 1'b1;
        grant_ctx = idx[CTX_W-1:0];
      end
    end
  end

  always_comb begin
    if (entry.reserved) begin
      dec_valid = served_state[entry.ctx];
      dec_ctx   = entry.ctx;
    end else begin
      dec_valid = grant;
      dec_ctx   = grant_ctx;
    end
    if (!dec_valid) begin
      dec_ctx = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < ROUND_SLOTS; s++) begin
        table_q[s].reserved <= (s % 8) < NSC;
        table_q[s].ctx      <= CTX_W'(s % 8);
      end
      cap_q   <= {MAX_NSC{CAP_W'(8)}};
      spare_q <= '0;
      ptr_q   <= '0;
    end else if (decide) begin
      if (zero_decision) begin
        table_q <= glb_cfg.slot_table;
        cap_q   <= cap_use;
      end
      spare_q <= spare_use;
      if (!entry.reserved && grant) begin
        spare_q[grant_ctx] <= spare_use[grant_ctx] + 1'b1;
        ptr_q              <= (32'(grant_ctx) == NSC - 1) ? '0 : grant_ctx + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pending decisions, one entry per slot
  // ---------------------------------------------------------------------------
  pend_t [ROUND_SLOTS-1:0] pend_q;
  pend_t                   now_entry;
  logic                    now_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= '0;
    end else begin
      for (int s = 0; s < ROUND_SLOTS; s++) begin
        if (pend_q[s].valid && cleared_now[pend_q[s].owner]) begin
          pend_q[s].cleared <= 1'b1;
        end
      end
      if (decide) begin
        pend_q[next_slot].valid    <= dec_valid;
        pend_q[next_slot].reserved <= entry.reserved;
        pend_q[next_slot].cleared  <= 1'b0;
        pend_q[next_slot].owner    <= dec_ctx;
      end
    end
  end

  assign now_entry = pend_q[slot_q];

  always_comb begin
    now_ok = 1'b0;
    if (now_entry.valid && !now_entry.cleared) begin
      now_ok = now_entry.reserved ? served_state[now_entry.owner] : acquiring[now_entry.owner];
    end
  end

  // ---------------------------------------------------------------------------
  // Scheduler outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    sched = '0;
    if (first_cyc) begin
      sched.slot_start = 1'b1;
      sched.slot_idx   = slot_q;
      sched.next_valid = dec_valid;
      sched.next_ctx   = dec_ctx;
      sched.now_valid  = now_ok;
      sched.now_ctx    = now_ok ? now_entry.owner : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Checked in simulation and in formal builds, skipped in synthesis
`ifdef FORMAL
  `define OSD_CTX_SCHED_CHECKS
`elsif SYNTHESIS
`else
  `define OSD_CTX_SCHED_CHECKS
`endif

`ifdef OSD_CTX_SCHED_CHECKS
  logic [NSC-1:0][3:0] wait_q;

  // consecutive spare decisions at which an eligible context waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (decide && !entry.reserved) begin
      for (int c = 0; c < NSC; c++) begin
        if (!spare_ok[c] || (grant && (32'(grant_ctx) == c))) begin
          wait_q[c] <= '0;
        end else begin
          wait_q[c] <= wait_q[c] + 1'b1;
        end
      end
    end
  end

  initial begin
    assert (CFG.lead >= 1 && CFG.lead < ROUND_SLOTS)
    else $fatal(1, "lead must lie in 1 to 15");
    assert (CFG.nsc >= 1 && CFG.nsc <= MAX_NSC)
    else $fatal(1, "nsc must lie in 1 to 4");
  end

  // reserved slots never lent
  a_decide_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(decide && entry.reserved && dec_valid) || (dec_ctx == entry.ctx));

  a_serve_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(sched.now_valid && now_entry.reserved) || (sched.now_ctx == now_entry.owner));

  // tracking contexts never take spare slots
  a_decide_track_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(decide && !entry.reserved && dec_valid) || !tracking[dec_ctx]);

  a_serve_track_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(sched.now_valid && !now_entry.reserved) || !tracking[sched.now_ctx]);

  a_served_not_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sched.now_valid || (!now_entry.cleared && now_entry.valid));

  a_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ptr_q) < NSC);

`ifndef FORMAL
  logic               decide_q;
  logic  [SLOT_W-1:0] decided_slot_q;
  pend_t              decision_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_q       <= 1'b0;
      decided_slot_q <= '0;
      decision_q     <= '0;
    end else begin
      decide_q            <= decide;
      decided_slot_q      <= next_slot;
      decision_q.valid    <= dec_valid;
      decision_q.reserved <= entry.reserved;
      decision_q.cleared  <= 1'b0;
      decision_q.owner    <= dec_ctx;
    end
  end

  // a pending entry holds the decision made for its slot
  a_pend_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
    !decide_q || (pend_q[decided_slot_q] == decision_q));

  // only a decision or the owner's own clear changes an entry
  logic  [ROUND_SLOTS-1:0] keep;
  logic  [ROUND_SLOTS-1:0] keep_q;
  pend_t [ROUND_SLOTS-1:0] pend_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q      <= '0;
      pend_prev_q <= '0;
    end else begin
      keep_q      <= keep;
      pend_prev_q <= pend_q;
    end
  end

  for (genvar s = 0; s < ROUND_SLOTS; s++) begin : g_pend
    assign keep[s] = !(decide && next_slot == SLOT_W'(s)) &&
                     !(pend_q[s].valid && cleared_now[pend_q[s].owner]);

    a_pend_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      !keep_q[s] || (pend_q[s] == pend_prev_q[s]));
  end
`endif

  for (genvar c = 0; c < NSC; c++) begin : g_sva
    // capped spare share
    a_cap :
    assert property (@(posedge clk) disable iff (!rst_n) spare_q[c] <= cap_q[c]);

    a_grant_below_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(decide && !entry.reserved && grant && (32'(grant_ctx) == c)) ||
      (spare_use[c] < cap_use[c]));

    // bounded spare service, with the pointer distance that makes it inductive
    a_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q[c]) < NSC);

    a_wait_distance :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(wait_q[c]) + ((32'(c) + NSC - 32'(ptr_q)) % NSC) <= NSC - 1);

`ifndef FORMAL
    // a clear marks only its own pending entries
    for (genvar s = 0; s < ROUND_SLOTS; s++) begin : g_slot
      a_clear_own :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(decide && next_slot == SLOT_W'(s)) && pend_q[s].valid && !pend_q[s].cleared &&
        !cleared_now[pend_q[s].owner] |=> !pend_q[s].cleared);
    end
`endif
  end
`endif
  `undef OSD_CTX_SCHED_CHECKS

endmodule
