// =============================================================================
// osd_tr_loop.sv : clock-tone detector and proportional-integral timing loop
// =============================================================================

module osd_tr_loop
  import osd_pkg::*;
#(
    parameter osd_cfg_t    CFG       = OSD_CFG_DEFAULT,
    parameter type         tr_beat_t = logic,
    parameter int unsigned DELTA_W   = 17
) (
    input logic clk,
    input logic rst_n,

    // Control
    input logic       active,
    input logic       clear,
    input logic       narrow,
    input logic       acquire,
    input logic       cma_entry,
    input logic       parity_flip,
    input logic [4:0] kp,
    input logic [4:0] ki,
    input logic [4:0] kp_acq,
    input logic [4:0] ki_acq,
    input logic [5:0] ted_window,
    input logic [4:0] ted_det_shift,

    // Centroid report
    input logic        [       4:0] cent_ki,
    input logic                     cent_valid,
    input logic signed [CENT_W-1:0] centroid,

    // Output beats
    input tr_beat_t tr_beat,

    // Per-sample increment and symbol-centre parity
    output logic signed [DELTA_W-1:0] delta,
    output logic                      parity
);

  localparam int unsigned ACC_W = 32;
  localparam int unsigned MANT_W = 16;
  localparam int unsigned ERR_W = 13;
  localparam int unsigned PROP_SHIFT = 9;
  localparam int unsigned INC_SHIFT = 21;
  localparam int unsigned PROP_W = ERR_W + PROP_SHIFT;
  localparam int unsigned INC_W = ERR_W + INC_SHIFT;
  localparam int unsigned INT_W = 29;
  localparam int unsigned INT_FRAC = 12;
  localparam int unsigned CENT_SH = 15;
  localparam int unsigned CINC_W = CENT_W + CENT_SH + 1;
  localparam int signed DELTA_MAX = 1 << 15;
  // Specified sampling offset of 100 ppm plus a margin, 152.6 ppm
  localparam int signed INT_MAX = 1_310_720;

  typedef logic signed [PROP_W-1:0] prop_t;
  typedef logic signed [INC_W-1:0] inc_t;
  typedef logic signed [INT_W-1:0] integ_t;
  typedef logic signed [CINC_W-1:0] cinc_t;
  typedef logic signed [INC_W+1:0] wide_t;

  logic                         parity_q;

  // ---------------------------------------------------------------------------
  // Detector sums and window
  // ---------------------------------------------------------------------------
  logic                         det_idle;
  logic                         take;
  logic signed [8:0][ACC_W-1:0] window;
  logic                         par_last;

  osd_tr_ted #(
      .CFG      (CFG),
      .tr_beat_t(tr_beat_t),
      .ACC_W    (ACC_W)
  ) u_ted (
      .clk       (clk),
      .rst_n     (rst_n),
      .active    (active),
      .clear     (clear),
      .ted_window(ted_window),
      .tr_beat   (tr_beat),
      .det_idle  (det_idle),
      .take      (take),
      .window    (window),
      .par_last  (par_last)
  );

  // ---------------------------------------------------------------------------
  // Determinant and angle
  // ---------------------------------------------------------------------------
  logic                     vec_valid;
  logic                     vec_used;
  logic                     vec_trace;
  logic signed [MANT_W-1:0] vec_re;
  logic signed [MANT_W-1:0] vec_im;

  osd_tr_det #(
      .ACC_W (ACC_W),
      .MANT_W(MANT_W)
  ) u_det (
      .clk          (clk),
      .rst_n        (rst_n),
      .active       (active),
      .clear        (clear),
      .acquire      (acquire),
      .parity       (parity_q),
      .ted_det_shift(ted_det_shift),
      .take         (take),
      .window       (window),
      .idle         (det_idle),
      .vec_valid    (vec_valid),
      .vec_used     (vec_used),
      .vec_trace    (vec_trace),
      .vec_re       (vec_re),
      .vec_im       (vec_im)
  );

  logic                    err_valid;
  logic                    err_used;
  logic signed [ERR_W-1:0] err;

  osd_tr_cordic #(
      .IN_W (MANT_W),
      .ERR_W(ERR_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .active   (active && !clear),
      .in_valid (vec_valid),
      .in_used  (vec_used),
      .in_trace (vec_trace),
      .in_re    (vec_re),
      .in_im    (vec_im),
      .err_valid(err_valid),
      .err_used (err_used),
      .err      (err)
  );

  // ---------------------------------------------------------------------------
  // Gain shifts
  // ---------------------------------------------------------------------------
  logic        valid_g_q;
  prop_t       prop_q;
  inc_t        inc_q;
  logic  [4:0] gain_p;
  logic  [4:0] gain_i;

  assign gain_p = narrow ? kp : kp_acq;
  assign gain_i = narrow ? ki : ki_acq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_g_q <= 1'b0;
    end else begin
      valid_g_q <= err_valid && active && !clear;
    end
  end

  // Unused windows scale nothing, kept apart so the shifts stay signed
  always_ff @(posedge clk) begin
    if (err_valid) begin
      if (err_used) begin
        prop_q <= (prop_t'(err) <<< PROP_SHIFT) >>> gain_p;
        inc_q  <= (inc_t'(err) <<< INC_SHIFT) >>> gain_i;
      end else begin
        prop_q <= '0;
        inc_q  <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Centroid increment
  // ---------------------------------------------------------------------------
  logic  cent_accept;
  logic  cent_pend_q;
  cinc_t cent_scaled;
  cinc_t cent_inc_q;

  assign cent_accept = cent_valid && active;
  assign cent_scaled = (cinc_t'(centroid) <<< CENT_SH) >>> cent_ki;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cent_pend_q <= 1'b0;
    end else begin
      cent_pend_q <= cent_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (cent_accept) begin
      cent_inc_q <= -cent_scaled;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop registers
  // ---------------------------------------------------------------------------
  integ_t integ_q;
  logic signed [DELTA_W-1:0] delta_q;
  logic update;
  logic integrate;
  logic restart;
  logic turn;
  wide_t loop_term;
  wide_t cent_term;

  assign update    = valid_g_q && active;
  assign integrate = (valid_g_q || cent_pend_q) && active;
  assign restart   = cma_entry && active;
  assign turn      = parity_flip && active && !cma_entry;
  assign loop_term = valid_g_q ? wide_t'(inc_q) : '0;
  assign cent_term = cent_pend_q ? wide_t'(cent_inc_q) : '0;

  function automatic wide_t clamp(input wide_t value, input int signed limit);
    if (value > wide_t'(limit)) begin
      return wide_t'(limit);
    end else if (value < -wide_t'(limit)) begin
      return -wide_t'(limit);
    end
    return value;
  endfunction

  // Both sums are clamped inside the register ranges
  /* verilator lint_off UNUSEDSIGNAL */
  wide_t next_delta;
  wide_t next_integ;
  /* verilator lint_on UNUSEDSIGNAL */

  assign next_delta = clamp(wide_t'(prop_q) + (wide_t'(integ_q) >>> INT_FRAC), DELTA_MAX);
  assign next_integ = clamp(wide_t'(integ_q) + loop_term + cent_term, INT_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_q  <= '0;
      delta_q  <= '0;
      parity_q <= 1'b0;
    end else if (clear) begin
      integ_q  <= '0;
      delta_q  <= '0;
      parity_q <= 1'b0;
    end else begin
      if (turn) begin
        parity_q <= !parity_q;
      end
      // Every attempt starts from a zero offset. A value learned earlier can
      // lie 200 ppm from a leaf that returns, beyond the pull-in range.
      if (restart) begin
        integ_q  <= '0;
        delta_q  <= '0;
        parity_q <= par_last;
      end else begin
        if (update) begin
          delta_q <= DELTA_W'(next_delta);
        end
        if (integrate) begin
          integ_q <= INT_W'(next_integ);
        end
      end
    end
  end

  assign delta  = delta_q;
  assign parity = parity_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_delta_range;
    @(posedge clk) disable iff (!rst_n)
    (delta_q <= DELTA_W'(DELTA_MAX)) && (delta_q >= -DELTA_W'(DELTA_MAX));
  endproperty
  a_delta_range :
  assert property (p_delta_range);

  property p_integ_range;
    @(posedge clk) disable iff (!rst_n)
    (integ_q <= INT_W'(INT_MAX)) && (integ_q >= -INT_W'(INT_MAX));
  endproperty
  a_integ_range :
  assert property (p_integ_range);

  // The pipeline depth is checked directly
  /* verilator lint_off TICKCOUNT */
  property p_update_after_take;
    @(posedge clk) disable iff (!rst_n) valid_g_q |-> $past(
        take, 36
    );
  endproperty
  a_update_after_take :
  assert property (p_update_after_take);
  /* verilator lint_on TICKCOUNT */

  property p_delta_moves_after_beat;
    @(posedge clk) disable iff (!rst_n) (delta_q != $past(
        delta_q
    )) |-> $past(
        clear || update || restart
    );
  endproperty
  a_delta_moves_after_beat :
  assert property (p_delta_moves_after_beat);

  property p_integ_moves_on_update;
    @(posedge clk) disable iff (!rst_n) (integ_q != $past(
        integ_q
    )) |-> $past(
        clear || integrate || restart
    );
  endproperty
  a_integ_moves_on_update :
  assert property (p_integ_moves_on_update);

  property p_restart_from_zero;
    @(posedge clk) disable iff (!rst_n) restart |=> (integ_q == '0) && (delta_q == '0);
  endproperty
  a_restart_from_zero :
  assert property (p_restart_from_zero);

  property p_parity_moves;
    @(posedge clk) disable iff (!rst_n) (parity_q != $past(
        parity_q
    )) |-> $past(
        clear || restart || turn
    );
  endproperty
  a_parity_moves :
  assert property (p_parity_moves);

  property p_parity_turns;
    @(posedge clk) disable iff (!rst_n) turn && !clear |=> (parity_q != $past(
        parity_q
    ));
  endproperty
  a_parity_turns :
  assert property (p_parity_turns);

  property p_centroid_pending;
    @(posedge clk) disable iff (!rst_n) cent_accept |=> cent_pend_q;
  endproperty
  a_centroid_pending :
  assert property (p_centroid_pending);

  property p_centroid_from_report;
    @(posedge clk) disable iff (!rst_n) cent_pend_q |-> $past(
        cent_accept
    );
  endproperty
  a_centroid_from_report :
  assert property (p_centroid_from_report);
`endif

endmodule
