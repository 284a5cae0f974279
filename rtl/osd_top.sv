// =============================================================================
// osd_top.sv : four-subcarrier receive equalizer and carrier recovery
// =============================================================================

module osd_top
  import osd_pkg::*;
#(
  parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
  input  logic                                           clk,
  // Reset assertions sample rst_n on the falling edge of clk, and Verilator
  // counts that as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                           rst_n,
  /* verilator lint_on SYNCASYNCNET */

  // APB4 slave
  input  logic                                           psel,
  input  logic                                           penable,
  input  logic                                           pwrite,
  input  logic [APB_ADDR_W-1:0]                          paddr,
  input  logic [APB_DATA_W-1:0]                          pwdata,
  input  logic [APB_DATA_W/8-1:0]                        pstrb,
  input  logic [2:0]                                     pprot,
  output logic [APB_DATA_W-1:0]                          prdata,
  output logic                                           pready,
  output logic                                           pslverr,

  // Channelizer beats
  input  logic [CFG.nsc-1:0]                             in_valid,
  input  osd_in_smp_t [CFG.nsc-1:0][2*CFG.p-1:0]         in_x,
  input  osd_in_smp_t [CFG.nsc-1:0][2*CFG.p-1:0]         in_y,

  // LLR streams
  output logic [CFG.nsc-1:0]                             llr_tvalid,
  output logic [CFG.nsc-1:0][CFG.p*8*LLR_W-1:0]          llr_tdata,
  output logic [CFG.nsc-1:0][CFG.p+2:0]                  llr_tuser,
  output logic [CFG.nsc-1:0]                             llr_tlast,

  // Status streams
  output logic [CFG.nsc-1:0]                             sts_tvalid,
  output osd_status_t [CFG.nsc-1:0]                      sts_tdata,
  output logic [CFG.nsc-1:0]                             sts_tlast,

  output logic                                           irq
);

  `include "osd_types.svh"

  // ---------------------------------------------------------------------------
  // Reset release
  // ---------------------------------------------------------------------------
  logic rst_sync_n;

  osd_rst_sync u_rst_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  osd_glb_cfg_t                 glb_cfg;
  osd_ctx_cfg_t [CFG.nsc-1:0]   ctx_cfg;
  logic [CFG.nsc-1:0]           cfg_epoch;
  logic [CFG.nsc-1:0]           reset_req;
  logic                         table_take;
  osd_ctx_ctl_t [CFG.nsc-1:0]   ctl;
  osd_ctx_cnt_t [CFG.nsc-1:0]   cnt;
  logic [CFG.nsc-1:0]           lol;
  osd_sched_t                   sched;
  osd_cmd_t [CFG.nsc-1:0]       cmd;
  osd_upd_rpt_t [CFG.nsc-1:0]   rpt;
  osd_tr_ctl_t [CFG.nsc-1:0]    tr_ctl;
  osd_sync_t [CFG.nsc-1:0]      sync;
  osd_lane_evt_t [CFG.nsc-1:0]  evt;
  osd_ctx_sts_t [CFG.nsc-1:0]   sts;
  osd_foe_rsp_t                 foe_rsp;
  logic [CFG.nsc-1:0]           foe_req;
  logic [CFG.nsc-1:0]           hdr_sf_miss;
  logic [CFG.nsc-1:0][1:0]      hdr_shift;
  logic [CFG.nsc-1:0]           sing_check;
  logic [CFG.nsc-1:0]           sing_done;
  logic [CFG.nsc-1:0]           sing_flag;
  logic [CFG.nsc-1:0][NCO_W-1:0] foe_word;
  logic [CFG.nsc-1:0][NCO_EPOCH_W-1:0] nco_epoch;

  osd_win_t [CFG.nsc-1:0]       win;
  osd_dd_ref_t [CFG.nsc-1:0]    dd_ref;
  osd_bank_req_t [CFG.nsc-1:0]  bank_req;
  osd_bank_rsp_t [CFG.nsc-1:0]  bank_rsp;
  osd_eq_beat_t [CFG.nsc-1:0]   eq_beat;
  osd_cpr_beat_t [CFG.nsc-1:0]  cpr_beat;
  osd_llr_axis_t [CFG.nsc-1:0]  llr;
  osd_sts_axis_t [CFG.nsc-1:0]  sts_axis;
  logic          [CFG.nsc-1:0]  ted_parity;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < CFG.nsc; lane++) begin : g_lane
    osd_in_beat_t     in_beat;
    logic             framed;
    logic [NCO_W-1:0] nco_word;
    logic [CNT_W-1:0] slip_count;

    assign in_beat.valid = in_valid[lane];
    assign in_beat.x     = in_x[lane];
    assign in_beat.y     = in_y[lane];

    osd_lane #(
      .CFG       (CFG),
      .in_beat_t (osd_in_beat_t),
      .tr_beat_t (osd_tr_beat_t),
      .eq_beat_t (osd_eq_beat_t),
      .cpr_beat_t(osd_cpr_beat_t),
      .win_t     (osd_win_t),
      .dd_ref_t  (osd_dd_ref_t),
      .bank_req_t(osd_bank_req_t),
      .bank_rsp_t(osd_bank_rsp_t),
      .llr_axis_t(osd_llr_axis_t),
      .sts_axis_t(osd_sts_axis_t)
    ) u_lane (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .ctx_cfg   (ctx_cfg[lane]),
      .cfg_epoch (cfg_epoch[lane]),
      .glb_cfg   (glb_cfg),
      .ctl       (ctl[lane]),
      .cnt       (cnt[lane]),
      .sync      (sync[lane]),
      .in_beat   (in_beat),
      .tr_ctl    (tr_ctl[lane]),
      .bank_req  (bank_req[lane]),
      .bank_rsp  (bank_rsp[lane]),
      .win       (win[lane]),
      .dd_ref    (dd_ref[lane]),
      .eq_beat   (eq_beat[lane]),
      .cpr_beat  (cpr_beat[lane]),
      .llr       (llr[lane]),
      .sts       (sts_axis[lane]),
      .evt       (evt[lane]),
      .framed    (framed),
      .nco_word  (nco_word),
      .nco_epoch (nco_epoch[lane]),
      .ted_parity(ted_parity[lane]),
      .slip_count(slip_count)
    );

    assign llr_tvalid[lane] = llr[lane].tvalid;
    assign llr_tdata[lane]  = llr[lane].tdata;
    assign llr_tuser[lane]  = llr[lane].tuser;
    assign llr_tlast[lane]  = llr[lane].tlast;
    assign sts_tvalid[lane] = sts_axis[lane].tvalid;
    assign sts_tdata[lane]  = sts_axis[lane].tdata;
    assign sts_tlast[lane]  = sts_axis[lane].tlast;

    assign sts[lane].state      = ctl[lane].state;
    assign sts[lane].framed     = framed;
    assign sts[lane].nco_word   = nco_word;
    assign sts[lane].foe_word   = foe_word[lane];
    assign sts[lane].snr        = evt[lane].snr;
    assign sts[lane].slip_count = slip_count;
    assign sts[lane].cnt        = cnt[lane];
    assign sts[lane].lol        = lol[lane];
  end

  // ---------------------------------------------------------------------------
  // Shared update engine
  // ---------------------------------------------------------------------------
  osd_upd #(
    .CFG       (CFG),
    .win_t     (osd_win_t),
    .dd_ref_t  (osd_dd_ref_t),
    .bank_req_t(osd_bank_req_t),
    .bank_rsp_t(osd_bank_rsp_t)
  ) u_upd (
    .clk     (clk),
    .rst_n   (rst_sync_n),
    .ctx_cfg (ctx_cfg),
    .ctl     (ctl),
    .sched   (sched),
    .cmd       (cmd),
    .ted_parity(ted_parity),
    .win     (win),
    .dd_ref  (dd_ref),
    .bank_req(bank_req),
    .bank_rsp(bank_rsp),
    .tr_ctl  (tr_ctl),
    .rpt     (rpt)
  );

  // ---------------------------------------------------------------------------
  // Shared acquisition
  // ---------------------------------------------------------------------------
  osd_acq #(
    .CFG       (CFG),
    .eq_beat_t (osd_eq_beat_t),
    .cpr_beat_t(osd_cpr_beat_t)
  ) u_acq (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .glb_cfg    (glb_cfg),
    .ctx_cfg    (ctx_cfg),
    .ctl        (ctl),
    .foe_req    (foe_req),
    .eq_beat    (eq_beat),
    .foe_rsp    (foe_rsp),
    .cpr_beat   (cpr_beat),
    .nco_epoch  (nco_epoch),
    .sync       (sync),
    .hdr_sf_miss(hdr_sf_miss),
    .hdr_shift  (hdr_shift),
    .rpt        (rpt),
    .sing_check (sing_check),
    .sing_done  (sing_done),
    .sing_flag  (sing_flag)
  );

  // ---------------------------------------------------------------------------
  // Lock state machines and scheduler
  // ---------------------------------------------------------------------------
  osd_ctx #(
    .CFG(CFG)
  ) u_ctx (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .glb_cfg    (glb_cfg),
    .ctx_cfg    (ctx_cfg),
    .reset_req  (reset_req),
    .table_take (table_take),
    .evt        (evt),
    .rpt        (rpt),
    .foe_rsp    (foe_rsp),
    .sync       (sync),
    .hdr_sf_miss(hdr_sf_miss),
    .hdr_shift  (hdr_shift),
    .sing_done  (sing_done),
    .sing_flag  (sing_flag),
    .ctl        (ctl),
    .sched      (sched),
    .cmd        (cmd),
    .foe_req    (foe_req),
    .sing_check (sing_check),
    .cnt        (cnt),
    .lol        (lol),
    .foe_word   (foe_word)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  osd_regs #(
    .CFG(CFG)
  ) u_regs (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .pwdata    (pwdata),
    .pstrb     (pstrb),
    .pprot     (pprot),
    .prdata    (prdata),
    .pready    (pready),
    .pslverr   (pslverr),
    .glb_cfg   (glb_cfg),
    .ctx_cfg   (ctx_cfg),
    .cfg_epoch (cfg_epoch),
    .reset_req (reset_req),
    .table_take(table_take),
    .evt       (evt),
    .sts       (sts),
    .irq       (irq)
  );

endmodule
