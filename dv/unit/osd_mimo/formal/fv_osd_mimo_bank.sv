// =============================================================================
// fv_osd_mimo_bank.sv : formal harness for the osd_mimo bank rules
// =============================================================================

module fv_osd_mimo_bank
  import osd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic                  beat_valid,
    input logic [BEAT_IDX_W-1:0] beat_idx,
    input logic                  load,
    input logic                  swap
);

  localparam osd_cfg_t CFG = '{nsc: 1, p: 2, ntaps: 7, slot_cycles: 1, lead: 1};

  `include "osd_types.svh"

  osd_ctx_cfg_t  ctx_cfg;
  osd_ctx_ctl_t  ctl;
  osd_dd_ref_t   dd_ref;
  osd_tr_beat_t  tr_beat;
  osd_eq_beat_t  eq_beat;
  osd_win_t      win;
  osd_bank_req_t bank_req;
  osd_bank_rsp_t bank_rsp;

  always_comb begin
    ctx_cfg              = '0;
    dd_ref               = '0;
    ctl                  = '0;
    ctl.clear            = clear;
    tr_beat              = '0;
    tr_beat.valid        = beat_valid;
    tr_beat.tag.beat_idx = beat_idx;
    bank_req             = '0;
    bank_req.load        = load;
    bank_req.swap        = swap;
  end

  osd_mimo #(
      .CFG       (CFG),
      .tr_beat_t (osd_tr_beat_t),
      .eq_beat_t (osd_eq_beat_t),
      .win_t     (osd_win_t),
      .dd_ref_t  (osd_dd_ref_t),
      .bank_req_t(osd_bank_req_t),
      .bank_rsp_t(osd_bank_rsp_t)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx_cfg (ctx_cfg),
      .ctl     (ctl),
      .tr_beat (tr_beat),
      .eq_beat (eq_beat),
      .dd_ref  (dd_ref),
      .win     (win),
      .bank_req(bank_req),
      .bank_rsp(bank_rsp)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Observed history
  // ---------------------------------------------------------------------------
  logic load_accept;
  logic flip;
  logic prev_rst_n;
  logic prev_clear;
  logic prev_active;
  logic prev_pending;
  logic prev_beat;
  logic prev_swap;
  logic loaded;

  assign load_accept = rst_n & load & bank_rsp.load_ok & ~clear;
  assign flip        = bank_rsp.active != prev_active;

  always_ff @(posedge clk) begin
    prev_rst_n   <= rst_n;
    prev_clear   <= clear;
    prev_active  <= bank_rsp.active;
    prev_pending <= bank_rsp.swap_pending;
    prev_beat    <= u_dut.beat_in;
    prev_swap    <= swap;
    if (!rst_n || clear || init_q) begin
      loaded <= 1'b0;
    end else if (flip) begin
      loaded <= load_accept;
    end else begin
      loaded <= loaded | load_accept;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank rules
  // ---------------------------------------------------------------------------
  logic settled;

  assign settled = !init_q && rst_n && prev_rst_n && !prev_clear;

  always_comb begin
    if (!init_q && rst_n) begin
      // No filter block mixes tap banks
      assert (!(load_accept && win.valid && win.tag.bank != bank_rsp.active));

      // No load while a swap is pending
      assert (!(bank_rsp.swap_pending && bank_rsp.load_ok));
    end

    if (settled) begin
      // A beat uses the bank that was active when it entered
      assert (!win.valid || win.tag.bank == prev_active);

      // Swap only after a load, requested, never over a pending swap
      assert (!flip || (loaded && prev_swap && !prev_pending && bank_rsp.swap_pending));

      // A pending swap ends only with an entering beat
      assert (!(prev_pending && !bank_rsp.swap_pending) || prev_beat);
    end

    // Internal state matches the observed history, which makes the rules
    // inductive
    if (!init_q) begin
      assert (!u_dut.loaded_q || loaded);
      assert (win.valid == u_dut.stage_valid[1]);
      assert (win.tag.bank == u_dut.stage_tag[1].bank);
    end
  end

endmodule
