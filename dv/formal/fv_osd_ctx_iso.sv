// =============================================================================
// fv_osd_ctx_iso.sv : osd_ctx context isolation miter
// =============================================================================

module fv_osd_ctx_iso
  import osd_pkg::*;
#(
    parameter int unsigned NSC         = 2,
    parameter int unsigned SLOT_CYCLES = 1,
    parameter int unsigned LEAD        = 2,
    parameter int unsigned ISO         = 0
) (
    input logic clk,
    input logic rst_n,

    // Shared inputs
    input osd_glb_cfg_t                 glb_cfg,
    input osd_foe_rsp_t                 foe_rsp,
    input osd_ctx_cfg_t  [NSC-1:0]      ctx_cfg,
    input logic          [NSC-1:0]      reset_req,
    input osd_lane_evt_t [NSC-1:0]      evt,
    input osd_upd_rpt_t  [NSC-1:0]      rpt,
    input osd_sync_t     [NSC-1:0]      sync,
    input logic          [NSC-1:0]      hdr_sf_miss,
    input logic          [NSC-1:0][1:0] hdr_shift,
    input logic          [NSC-1:0]      sing_done,
    input logic          [NSC-1:0]      sing_flag,

    // Second copy's own inputs for context ISO
    input osd_ctx_cfg_t        iso_ctx_cfg,
    input logic                iso_reset_req,
    input osd_lane_evt_t       iso_evt,
    input osd_upd_rpt_t        iso_rpt,
    input osd_sync_t           iso_sync,
    input logic                iso_hdr_sf_miss,
    input logic          [1:0] iso_hdr_shift,
    input logic                iso_sing_done,
    input logic                iso_sing_flag
);

  localparam osd_cfg_t CFG = '{nsc: NSC, p: 2, ntaps: 7, slot_cycles: SLOT_CYCLES, lead: LEAD};

  // ---------------------------------------------------------------------------
  // Second copy inputs
  // ---------------------------------------------------------------------------
  osd_ctx_cfg_t  [NSC-1:0]      b_ctx_cfg;
  logic          [NSC-1:0]      b_reset_req;
  osd_lane_evt_t [NSC-1:0]      b_evt;
  osd_upd_rpt_t  [NSC-1:0]      b_rpt;
  osd_sync_t     [NSC-1:0]      b_sync;
  logic          [NSC-1:0]      b_hdr_sf_miss;
  logic          [NSC-1:0][1:0] b_hdr_shift;
  logic          [NSC-1:0]      b_sing_done;
  logic          [NSC-1:0]      b_sing_flag;

  always_comb begin
    b_ctx_cfg          = ctx_cfg;
    b_reset_req        = reset_req;
    b_evt              = evt;
    b_rpt              = rpt;
    b_sync             = sync;
    b_hdr_sf_miss      = hdr_sf_miss;
    b_hdr_shift        = hdr_shift;
    b_sing_done        = sing_done;
    b_sing_flag        = sing_flag;
    b_ctx_cfg[ISO]     = iso_ctx_cfg;
    b_reset_req[ISO]   = iso_reset_req;
    b_evt[ISO]         = iso_evt;
    b_rpt[ISO]         = iso_rpt;
    b_sync[ISO]        = iso_sync;
    b_hdr_sf_miss[ISO] = iso_hdr_sf_miss;
    b_hdr_shift[ISO]   = iso_hdr_shift;
    b_sing_done[ISO]   = iso_sing_done;
    b_sing_flag[ISO]   = iso_sing_flag;
  end

  // ---------------------------------------------------------------------------
  // Two copies
  // ---------------------------------------------------------------------------
  logic                              a_table_take;
  logic                              b_table_take;
  osd_ctx_ctl_t [NSC-1:0]            a_ctl;
  osd_ctx_ctl_t [NSC-1:0]            b_ctl;
  osd_sched_t                        a_sched;
  osd_sched_t                        b_sched;
  osd_cmd_t     [NSC-1:0]            a_cmd;
  osd_cmd_t     [NSC-1:0]            b_cmd;
  logic         [NSC-1:0]            a_foe_req;
  logic         [NSC-1:0]            b_foe_req;
  logic         [NSC-1:0]            a_sing_check;
  logic         [NSC-1:0]            b_sing_check;
  osd_ctx_cnt_t [NSC-1:0]            a_cnt;
  osd_ctx_cnt_t [NSC-1:0]            b_cnt;
  logic         [NSC-1:0][NCO_W-1:0] a_foe_word;
  logic         [NSC-1:0][NCO_W-1:0] b_foe_word;

  osd_ctx #(
      .CFG(CFG)
  ) u_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .glb_cfg    (glb_cfg),
      .ctx_cfg    (ctx_cfg),
      .reset_req  (reset_req),
      .table_take (a_table_take),
      .evt        (evt),
      .rpt        (rpt),
      .foe_rsp    (foe_rsp),
      .sync       (sync),
      .hdr_sf_miss(hdr_sf_miss),
      .hdr_shift  (hdr_shift),
      .sing_done  (sing_done),
      .sing_flag  (sing_flag),
      .ctl        (a_ctl),
      .sched      (a_sched),
      .cmd        (a_cmd),
      .foe_req    (a_foe_req),
      .sing_check (a_sing_check),
      .cnt        (a_cnt),
      .foe_word   (a_foe_word)
  );

  osd_ctx #(
      .CFG(CFG)
  ) u_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .glb_cfg    (glb_cfg),
      .ctx_cfg    (b_ctx_cfg),
      .reset_req  (b_reset_req),
      .table_take (b_table_take),
      .evt        (b_evt),
      .rpt        (b_rpt),
      .foe_rsp    (foe_rsp),
      .sync       (b_sync),
      .hdr_sf_miss(b_hdr_sf_miss),
      .hdr_shift  (b_hdr_shift),
      .sing_done  (b_sing_done),
      .sing_flag  (b_sing_flag),
      .ctl        (b_ctl),
      .sched      (b_sched),
      .cmd        (b_cmd),
      .foe_req    (b_foe_req),
      .sing_check (b_sing_check),
      .cnt        (b_cnt),
      .foe_word   (b_foe_word)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

`ifdef FORMAL
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Shared timing
  // ---------------------------------------------------------------------------
  a_iso_round :
  assert property (@(posedge clk) init_q || (a_table_take == b_table_take &&
    a_sched.slot_start == b_sched.slot_start && a_sched.slot_idx == b_sched.slot_idx));

  a_iso_table :
  assert property (@(posedge clk) init_q || (u_a.u_sched.table_q == u_b.u_sched.table_q &&
    u_a.u_sched.cap_q == u_b.u_sched.cap_q));

  // ---------------------------------------------------------------------------
  // Reserved pending entries of the other contexts
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < ROUND_SLOTS; s++) begin : g_pend
    a_iso_pend_a :
    assert property (@(posedge clk) init_q ||
      !(u_a.u_sched.pend_q[s].valid && u_a.u_sched.pend_q[s].reserved &&
        32'(u_a.u_sched.pend_q[s].owner) != ISO) ||
      (u_a.u_sched.pend_q[s] == u_b.u_sched.pend_q[s]));

    a_iso_pend_b :
    assert property (@(posedge clk) init_q ||
      !(u_b.u_sched.pend_q[s].valid && u_b.u_sched.pend_q[s].reserved &&
        32'(u_b.u_sched.pend_q[s].owner) != ISO) ||
      (u_a.u_sched.pend_q[s] == u_b.u_sched.pend_q[s]));
  end

  // ---------------------------------------------------------------------------
  // Every other context
  // ---------------------------------------------------------------------------
  for (genvar d = 0; d < NSC; d++) begin : g_other
    if (d != ISO) begin : g_used
      logic a_rsv_dec;
      logic b_rsv_dec;
      logic a_rsv_now;
      logic b_rsv_now;
      logic a_trk_now;
      logic b_trk_now;

      assign a_rsv_dec = a_sched.next_valid && 32'(a_sched.next_ctx) == d &&
                         u_a.u_sched.entry.reserved;
      assign b_rsv_dec = b_sched.next_valid && 32'(b_sched.next_ctx) == d &&
                         u_b.u_sched.entry.reserved;
      assign a_rsv_now = a_sched.now_valid && 32'(a_sched.now_ctx) == d &&
                         u_a.u_sched.now_entry.reserved;
      assign b_rsv_now = b_sched.now_valid && 32'(b_sched.now_ctx) == d &&
                         u_b.u_sched.now_entry.reserved;
      assign a_trk_now = a_sched.now_valid && 32'(a_sched.now_ctx) == d &&
                         a_ctl[d].state == LOCK_TRACK;
      assign b_trk_now = b_sched.now_valid && 32'(b_sched.now_ctx) == d &&
                         b_ctl[d].state == LOCK_TRACK;

      // lock state machine
      a_iso_fsm :
      assert property (@(posedge clk) init_q || u_a.g_fsm[d].u_fsm.q == u_b.g_fsm[d].u_fsm.q);

      a_iso_outputs :
      assert property (@(posedge clk) init_q || (a_ctl[d] == b_ctl[d] && a_cmd[d] == b_cmd[d] &&
        a_foe_req[d] == b_foe_req[d] && a_sing_check[d] == b_sing_check[d] &&
        a_cnt[d] == b_cnt[d] && a_foe_word[d] == b_foe_word[d]));

      // reserved slots, and every slot of a tracking context
      a_iso_reserved_decision :
      assert property (@(posedge clk) init_q || a_rsv_dec == b_rsv_dec);

      a_iso_reserved_service :
      assert property (@(posedge clk) init_q || a_rsv_now == b_rsv_now);

      a_iso_track_service :
      assert property (@(posedge clk) init_q || a_trk_now == b_trk_now);
    end
  end

endmodule
