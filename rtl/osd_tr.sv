// =============================================================================
// osd_tr.sv : NCO, elastic buffer and timing recovery
// =============================================================================

module osd_tr
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG       = OSD_CFG_DEFAULT,
    parameter type      in_beat_t = logic,
    parameter type      tr_beat_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Context control
    // Only the timing gains, the watchdog limit and three control fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_ctx_cfg_t ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         cfg_epoch,
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_glb_cfg_t glb_cfg,
    input osd_ctx_ctl_t ctl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Engine, frequency tracking and frame sync
    input osd_tr_ctl_t             tr_ctl,
    input logic signed [NCO_W-1:0] ft_word,
    // The swap and quadrant fields are for osd_cpr
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_sync_t               sync,
    /* verilator lint_on UNUSEDSIGNAL */

    // Beats
    input  in_beat_t in_beat,
    output tr_beat_t tr_beat,

    // Events and status
    output logic                   sf_boundary,
    output logic                   buf_error,
    output logic                   wd_expired,
    output logic                   framed,
    output logic [      NCO_W-1:0] nco_word,
    output logic [NCO_EPOCH_W-1:0] nco_epoch,
    output logic                   ted_parity
);

  localparam int unsigned NS = 2 * CFG.p;
  localparam int unsigned NW = NS + 4;
  localparam int unsigned NBEATS = SF_SYMBOLS / CFG.p;
  localparam int unsigned MU_W = 21;
  localparam int unsigned DELTA_W = 17;
  localparam int unsigned WD_W = 16;
  localparam int unsigned CENT_FRAC_W = 6;

  // ---------------------------------------------------------------------------
  // Internal beats
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   valid;
    logic [NCO_EPOCH_W-1:0] epoch;
    osd_smp_t [NS-1:0]      x;
    osd_smp_t [NS-1:0]      y;
  } rot_beat_t;

  typedef struct packed {
    logic                      valid;
    logic                      restart;
    logic [BEAT_IDX_W-1:0]     beat_idx;
    logic                      framed;
    logic [NCO_EPOCH_W-1:0]    epoch;
    logic [MU_W-1:0]           mu;
    logic signed [DELTA_W-1:0] delta;
    logic signed [DELTA_W+1:0] delta3;
    osd_smp_t [NW-1:0]         x;
    osd_smp_t [NW-1:0]         y;
  } win_beat_t;

  // ---------------------------------------------------------------------------
  // Context state
  // ---------------------------------------------------------------------------
  logic active;
  logic track;
  logic acquire;
  logic narrow;

  assign active  = (ctl.state != LOCK_OFF) && !ctl.clear;
  assign track   = ctl.state == LOCK_TRACK;
  assign acquire = (ctl.state == LOCK_CMA) || (ctl.state == LOCK_FOE);
  assign narrow  = (ctl.state == LOCK_SYNC) || (ctl.state == LOCK_TRACK);

  // ---------------------------------------------------------------------------
  // NCO and derotator
  // ---------------------------------------------------------------------------
  // Only the part of the centroid off the nearest whole tap is used, because
  // the taps may settle on either sample parity and a row shift moves the
  // centroid by one tap.
  logic signed [CENT_W-1:0] centroid;

  assign centroid = CENT_W'($signed(tr_ctl.centroid[CENT_FRAC_W-1:0]));

  rot_beat_t rot_beat;

  osd_tr_nco #(
      .CFG       (CFG),
      .in_beat_t (in_beat_t),
      .rot_beat_t(rot_beat_t)
  ) u_nco (
      .clk      (clk),
      .rst_n    (rst_n),
      .active   (active),
      .clear    (ctl.clear),
      .cma_entry(ctl.cma_entry),
      .nco_wr   (tr_ctl.nco_wr),
      .acq_word (tr_ctl.nco_word),
      .ft_word  (ft_word),
      .in_beat  (in_beat),
      .rot_beat (rot_beat),
      .nco_word (nco_word),
      .nco_epoch(nco_epoch)
  );

  // ---------------------------------------------------------------------------
  // Elastic buffer
  // ---------------------------------------------------------------------------
  win_beat_t                 win_beat;
  logic signed [DELTA_W-1:0] delta;

  osd_tr_buf #(
      .CFG       (CFG),
      .rot_beat_t(rot_beat_t),
      .win_beat_t(win_beat_t),
      .DELTA_W   (DELTA_W)
  ) u_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .active       (active),
      .clear        (ctl.clear),
      .cma_entry    (ctl.cma_entry),
      .cent_kp      (ctx_cfg.cent_kp),
      .cent_valid   (tr_ctl.cent_valid),
      .centroid     (centroid),
      .sync_valid   (sync.valid),
      .sync_beat_idx(sync.beat_idx),
      .sync_offset  (sync.offset),
      .delta        (delta),
      .rot_beat     (rot_beat),
      .win_beat     (win_beat),
      .framed       (framed),
      .buf_error    (buf_error)
  );

  // ---------------------------------------------------------------------------
  // Interpolator
  // ---------------------------------------------------------------------------
  logic restart;

  osd_tr_interp #(
      .CFG       (CFG),
      .win_beat_t(win_beat_t),
      .tr_beat_t (tr_beat_t)
  ) u_interp (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (active),
      .cfg_epoch  (cfg_epoch),
      .track      (track),
      .framed     (framed),
      .win_beat   (win_beat),
      .tr_beat    (tr_beat),
      .sf_boundary(sf_boundary),
      .restart    (restart)
  );

  // ---------------------------------------------------------------------------
  // Timing loop
  // ---------------------------------------------------------------------------
  osd_tr_loop #(
      .CFG      (CFG),
      .tr_beat_t(tr_beat_t),
      .DELTA_W  (DELTA_W)
  ) u_loop (
      .clk          (clk),
      .rst_n        (rst_n),
      .active       (active),
      .clear        (ctl.clear),
      .narrow       (narrow),
      .acquire      (acquire),
      .cma_entry    (ctl.cma_entry),
      .parity_flip  (ctl.parity_flip),
      .kp           (ctx_cfg.tr_kp),
      .ki           (ctx_cfg.tr_ki),
      .kp_acq       (ctx_cfg.tr_kp_acq),
      .ki_acq       (ctx_cfg.tr_ki_acq),
      .ted_window   (ctx_cfg.ted_window),
      .ted_det_shift(ctx_cfg.ted_det_shift),
      .cent_ki      (ctx_cfg.cent_ki),
      .cent_valid   (tr_ctl.cent_valid),
      .centroid     (centroid),
      .tr_beat      (tr_beat),
      .delta        (delta),
      .parity       (ted_parity)
  );

  // ---------------------------------------------------------------------------
  // Input watchdog
  // ---------------------------------------------------------------------------
  logic [WD_W-1:0] wd_count_q;
  logic [WD_W-1:0] wd_next;
  logic            wd_expired_q;

  // A limit lowered below the running count expires in the next cycle
  assign wd_next = (wd_count_q >= glb_cfg.watchdog_limit) ? glb_cfg.watchdog_limit :
                   wd_count_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_count_q   <= '0;
      wd_expired_q <= 1'b0;
    end else if (in_beat.valid || (ctl.state == LOCK_OFF) || ctl.clear) begin
      wd_count_q   <= '0;
      wd_expired_q <= 1'b0;
    end else begin
      // Held once expired, so a limit raised above the count does not end it
      wd_count_q   <= wd_next;
      wd_expired_q <= wd_expired_q || (wd_next == glb_cfg.watchdog_limit);
    end
  end

  assign wd_expired = wd_expired_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [BEAT_IDX_W-1:0] last_idx_q;
  logic                  seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_idx_q <= '0;
      seen_q     <= 1'b0;
    end else if (tr_beat.valid) begin
      last_idx_q <= tr_beat.tag.beat_idx;
      seen_q     <= 1'b1;
    end
  end

  property p_beat_idx_steps;
    @(posedge clk) disable iff (!rst_n)
    (tr_beat.valid && !restart && seen_q) |->
      tr_beat.tag.beat_idx == BEAT_IDX_W'((int'(last_idx_q) + 1) % NBEATS);
  endproperty
  a_beat_idx_steps :
  assert property (p_beat_idx_steps);

  property p_beat_idx_range;
    @(posedge clk) disable iff (!rst_n) tr_beat.valid |-> int'(tr_beat.tag.beat_idx) < NBEATS;
  endproperty
  a_beat_idx_range :
  assert property (p_beat_idx_range);

  property p_boundary_is_sof;
    @(posedge clk) disable iff (!rst_n)
    sf_boundary == (tr_beat.valid && tr_beat.tag.beat_idx == '0);
  endproperty
  a_boundary_is_sof :
  assert property (p_boundary_is_sof);

  property p_idle_when_off;
    @(posedge clk) disable iff (!rst_n) (ctl.state == LOCK_OFF) |=> !tr_beat.valid;
  endproperty
  a_idle_when_off :
  assert property (p_idle_when_off);

  property p_watchdog_clears_on_beat;
    @(posedge clk) disable iff (!rst_n) in_beat.valid |=> !wd_expired;
  endproperty
  a_watchdog_clears_on_beat :
  assert property (p_watchdog_clears_on_beat);

  property p_bank_zero;
    @(posedge clk) disable iff (!rst_n) tr_beat.valid |-> !tr_beat.tag.bank;
  endproperty
  a_bank_zero :
  assert property (p_bank_zero);
`endif

endmodule
