// =============================================================================
// osd_tr_loop.sv : Gardner detector and proportional-integral timing loop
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
    input logic       track,
    input logic [4:0] kp,
    input logic [4:0] ki,
    input logic [4:0] kp_acq,
    input logic [4:0] ki_acq,

    // Centroid report
    input logic        [       4:0] cent_ki,
    input logic                     cent_valid,
    input logic signed [CENT_W-1:0] centroid,

    // Output beats, the tag is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input tr_beat_t tr_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    // Per-sample increment
    output logic signed [DELTA_W-1:0] delta
);

  localparam int unsigned NS = 2 * CFG.p;
  localparam int unsigned LOG_P = $clog2(CFG.p);
  localparam int unsigned TERMS = 4 * CFG.p;
  localparam int unsigned SUM1 = CFG.p;
  localparam int unsigned SUM2 = (SUM1 + 3) / 4;
  localparam int unsigned DIFF_W = SMP_W + 1;
  localparam int unsigned PROD_W = DIFF_W + SMP_W;
  localparam int unsigned DET_W = 25;
  localparam int unsigned INC_SHIFT = 9;
  localparam int unsigned INC_W = DET_W + INC_SHIFT;
  localparam int unsigned INT_W = 29;
  localparam int unsigned INT_FRAC = 12;
  localparam int unsigned CENT_SH = 15;
  localparam int unsigned CINC_W = CENT_W + CENT_SH + 1;
  localparam int signed DELTA_MAX = 1 << 15;
  localparam int signed INT_MAX = 1 << 27;

  typedef logic signed [SMP_W-1:0] smp_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [DET_W-1:0] det_t;
  typedef logic signed [INC_W-1:0] inc_t;
  typedef logic signed [INT_W-1:0] integ_t;
  typedef logic signed [CINC_W-1:0] cinc_t;
  typedef logic signed [INC_W+1:0] wide_t;

  // ---------------------------------------------------------------------------
  // Previous centre and midpoint, per polarization
  // ---------------------------------------------------------------------------
  osd_smp_t prev_centre_q[2];
  osd_smp_t prev_mid_q   [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pol = 0; pol < 2; pol++) begin
        prev_centre_q[pol] <= '0;
        prev_mid_q[pol]    <= '0;
      end
    end else if (clear) begin
      for (int pol = 0; pol < 2; pol++) begin
        prev_centre_q[pol] <= '0;
        prev_mid_q[pol]    <= '0;
      end
    end else if (tr_beat.valid) begin
      prev_centre_q[0] <= tr_beat.x[NS-2];
      prev_mid_q[0]    <= tr_beat.x[NS-1];
      prev_centre_q[1] <= tr_beat.y[NS-2];
      prev_mid_q[1]    <= tr_beat.y[NS-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Detector products
  // ---------------------------------------------------------------------------
  // Terms are ordered [pol][symbol][I, Q]
  logic valid_p_q;
  prod_t prod_q[TERMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p_q <= 1'b0;
    end else begin
      valid_p_q <= tr_beat.valid && active;
    end
  end

  always_ff @(posedge clk) begin
    if (tr_beat.valid) begin
      for (int pol = 0; pol < 2; pol++) begin
        for (int n = 0; n < CFG.p; n++) begin
          osd_smp_t centre;
          osd_smp_t earlier;
          osd_smp_t mid;
          diff_t    diff_re;
          diff_t    diff_im;
          centre = (pol == 0) ? tr_beat.x[2*n] : tr_beat.y[2*n];
          if (n == 0) begin
            earlier = prev_centre_q[pol];
            mid    = prev_mid_q[pol];
          end else begin
            earlier = (pol == 0) ? tr_beat.x[2*n-2] : tr_beat.y[2*n-2];
            mid    = (pol == 0) ? tr_beat.x[2*n-1] : tr_beat.y[2*n-1];
          end
          diff_re = diff_t'(earlier.re) - diff_t'(centre.re);
          diff_im = diff_t'(earlier.im) - diff_t'(centre.im);
          prod_q[(pol*CFG.p+n)*2]   <= prod_t'(diff_re) * prod_t'(mid.re);
          prod_q[(pol*CFG.p+n)*2+1] <= prod_t'(diff_im) * prod_t'(mid.im);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Adder tree, two levels per stage
  // ---------------------------------------------------------------------------
  logic valid_s1_q;
  logic valid_s2_q;
  logic valid_s3_q;
  det_t sum1_q[SUM1];
  det_t sum2_q[SUM2];
  det_t detector_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else begin
      valid_s1_q <= valid_p_q && active;
      valid_s2_q <= valid_s1_q && active;
      valid_s3_q <= valid_s2_q && active;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p_q) begin
      for (int g = 0; g < SUM1; g++) begin
        sum1_q[g] <= det_t'(prod_q[4*g]) + det_t'(prod_q[4*g+1]) +
                     det_t'(prod_q[4*g+2]) + det_t'(prod_q[4*g+3]);
      end
    end
    if (valid_s1_q) begin
      for (int g = 0; g < SUM2; g++) begin
        det_t partial;
        partial = '0;
        for (int k = 4 * g; k < 4 * g + 4; k++) begin
          if (k < SUM1) begin
            partial = partial + sum1_q[k];
          end
        end
        sum2_q[g] <= partial;
      end
    end
    if (valid_s2_q) begin
      det_t total;
      total = '0;
      for (int g = 0; g < SUM2; g++) begin
        total = total + sum2_q[g];
      end
      detector_q <= total;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain shifts
  // ---------------------------------------------------------------------------
  logic       valid_g_q;
  det_t       prop_q;
  inc_t       inc_q;
  det_t       normalized;
  logic [4:0] gain_p;
  logic [4:0] gain_i;

  assign normalized = detector_q <<< (3 - LOG_P);
  assign gain_p     = track ? kp : kp_acq;
  assign gain_i     = track ? ki : ki_acq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_g_q <= 1'b0;
    end else begin
      valid_g_q <= valid_s3_q && active;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      prop_q <= normalized >>> gain_p;
      inc_q  <= (inc_t'(normalized) <<< INC_SHIFT) >>> gain_i;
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
  logic gardner;
  logic integrate;
  wide_t gardner_term;
  wide_t cent_term;

  assign gardner      = valid_g_q && active;
  assign integrate    = (valid_g_q || cent_pend_q) && active;
  assign gardner_term = valid_g_q ? wide_t'(inc_q) : '0;
  assign cent_term    = cent_pend_q ? wide_t'(cent_inc_q) : '0;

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
  assign next_integ = clamp(wide_t'(integ_q) + gardner_term + cent_term, INT_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_q <= '0;
      delta_q <= '0;
    end else if (clear) begin
      integ_q <= '0;
      delta_q <= '0;
    end else begin
      if (gardner) begin
        delta_q <= DELTA_W'(next_delta);
      end
      if (integrate) begin
        integ_q <= INT_W'(next_integ);
      end
    end
  end

  assign delta = delta_q;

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

  property p_delta_moves_after_beat;
    @(posedge clk) disable iff (!rst_n) (delta_q != $past(
        delta_q
    )) |-> $past(
        clear || gardner
    );
  endproperty
  a_delta_moves_after_beat :
  assert property (p_delta_moves_after_beat);

  property p_integ_moves_on_update;
    @(posedge clk) disable iff (!rst_n) (integ_q != $past(
        integ_q
    )) |-> $past(
        clear || integrate
    );
  endproperty
  a_integ_moves_on_update :
  assert property (p_integ_moves_on_update);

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
