// =============================================================================
// osd_mimo_rot.sv : memoryless 2x2 input rotator of osd_mimo
// =============================================================================

module osd_mimo_rot
  import osd_pkg::*;
  import osd_mimo_pkg::*;
#(
    parameter osd_cfg_t CFG       = OSD_CFG_DEFAULT,
    parameter type      tr_beat_t = logic
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Rotator of the beats accepted in this cycle
    input osd_rot_mat_t rot,

    input  tr_beat_t tr_beat,
    output tr_beat_t rot_beat
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned P = CFG.p;
  localparam int unsigned NSMP = 2 * P;
  localparam int unsigned SMP_SUM_W = SMP_W + 1;
  localparam int unsigned ROT_SUM_W = ROT_W + 1;
  localparam int unsigned PROD_W = SMP_W + ROT_SUM_W;
  localparam int unsigned SUM_W = PROD_W + 2;

  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (ROT_FRAC - 1);
  localparam logic signed [SUM_W-1:0] SMP_MAX = SUM_W'((1 << (SMP_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] SMP_MIN = -SUM_W'(1 << (SMP_W - 1));

  // ---------------------------------------------------------------------------
  // Stage 1: three real products per entry and sample
  // ---------------------------------------------------------------------------
  // With sample a + jb and entry c + jd, the products are c(a + b), a(d - c)
  // and b(c + d), as in the butterfly slices.
  osd_smp_t    [1:0][NSMP-1:0]                smp;
  logic signed [1:0][NSMP-1:0][SMP_SUM_W-1:0] smp_sum;
  logic signed [1:0][     1:0][ROT_SUM_W-1:0] rot_diff;
  logic signed [1:0][     1:0][ROT_SUM_W-1:0] rot_sum;

  always_comb begin
    for (int i = 0; i < NSMP; i++) begin
      smp[0][i] = tr_beat.x[i];
      smp[1][i] = tr_beat.y[i];
    end
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < NSMP; i++) begin
        smp_sum[p][i] = SMP_SUM_W'($signed(smp[p][i].re)) + SMP_SUM_W'($signed(smp[p][i].im));
      end
    end
    for (int q = 0; q < 2; q++) begin
      for (int p = 0; p < 2; p++) begin
        rot_diff[q][p] = ROT_SUM_W'($signed(rot[q][p].im)) - ROT_SUM_W'($signed(rot[q][p].re));
        rot_sum[q][p]  = ROT_SUM_W'($signed(rot[q][p].im)) + ROT_SUM_W'($signed(rot[q][p].re));
      end
    end
  end

  // Indexed [rotated polarization][input polarization][sample]
  logic signed [1:0][1:0][NSMP-1:0][PROD_W-1:0] prod_shared;
  logic signed [1:0][1:0][NSMP-1:0][PROD_W-1:0] prod_by_re;
  logic signed [1:0][1:0][NSMP-1:0][PROD_W-1:0] prod_by_im;

  always_ff @(posedge clk) begin
    for (int q = 0; q < 2; q++) begin
      for (int p = 0; p < 2; p++) begin
        for (int i = 0; i < NSMP; i++) begin
          prod_shared[q][p][i] <= $signed(smp_sum[p][i]) * $signed(rot[q][p].re);
          prod_by_re[q][p][i]  <= $signed(smp[p][i].re) * $signed(rot_diff[q][p]);
          prod_by_im[q][p][i]  <= $signed(smp[p][i].im) * $signed(rot_sum[q][p]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: sums over both input polarizations
  // ---------------------------------------------------------------------------
  // Indexed [rotated polarization][re, im][sample]
  logic signed [1:0][1:0][NSMP-1:0][SUM_W-1:0] sum;

  function automatic logic signed [SUM_W-1:0] wide(input logic [PROD_W-1:0] value);
    return SUM_W'($signed(value));
  endfunction

  always_ff @(posedge clk) begin
    for (int q = 0; q < 2; q++) begin
      for (int i = 0; i < NSMP; i++) begin
        sum[q][0][i] <= (wide(
            prod_shared[q][0][i]
        ) - wide(
            prod_by_im[q][0][i]
        )) + (wide(
            prod_shared[q][1][i]
        ) - wide(
            prod_by_im[q][1][i]
        ));
        sum[q][1][i] <= (wide(
            prod_shared[q][0][i]
        ) + wide(
            prod_by_re[q][0][i]
        )) + (wide(
            prod_shared[q][1][i]
        ) + wide(
            prod_by_re[q][1][i]
        ));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid and tag
  // ---------------------------------------------------------------------------
  logic     [ROT_LAT:1] stage_valid;
  osd_tag_t [ROT_LAT:1] stage_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (clear) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[ROT_LAT-1:1], tr_beat.valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[1] <= tr_beat.tag;
    for (int s = 2; s <= ROT_LAT; s++) begin
      stage_tag[s] <= stage_tag[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: rounding and saturation, ahead of the butterfly entry register
  // ---------------------------------------------------------------------------
  function automatic logic signed [SMP_W-1:0] round_sat(input logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] rounded;
    rounded = (value + ROUND_HALF) >>> ROT_FRAC;
    if (rounded > SMP_MAX) begin
      return SMP_MAX[SMP_W-1:0];
    end else if (rounded < SMP_MIN) begin
      return SMP_MIN[SMP_W-1:0];
    end
    return rounded[SMP_W-1:0];
  endfunction

  always_comb begin
    rot_beat       = '0;
    rot_beat.valid = stage_valid[ROT_LAT];
    rot_beat.tag   = stage_tag[ROT_LAT];
    for (int i = 0; i < NSMP; i++) begin
      rot_beat.x[i].re = round_sat(sum[0][0][i]);
      rot_beat.x[i].im = round_sat(sum[0][1][i]);
      rot_beat.y[i].re = round_sat(sum[1][0][i]);
      rot_beat.y[i].im = round_sat(sum[1][1][i]);
    end
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  initial begin
    assert (ROT_LAT == 2)
    else $fatal(1, "osd_mimo_rot: two stages ahead of the butterfly expected");
  end

  // Three-product form against the plain complex product, one cycle after
  // the products because they are not reset
  logic signed [1:0][1:0][NSMP-1:0][SUM_W-1:0] plain;

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      for (int i = 0; i < NSMP; i++) begin
        plain[q][0][i] = '0;
        plain[q][1][i] = '0;
        for (int p = 0; p < 2; p++) begin
          logic signed [SUM_W-1:0] sample_re;
          logic signed [SUM_W-1:0] sample_im;
          logic signed [SUM_W-1:0] coef_re;
          logic signed [SUM_W-1:0] coef_im;
          sample_re = SUM_W'($signed(smp[p][i].re));
          sample_im = SUM_W'($signed(smp[p][i].im));
          coef_re   = SUM_W'($signed(rot[q][p].re));
          coef_im   = SUM_W'($signed(rot[q][p].im));
          plain[q][0][i] += sample_re * coef_re - sample_im * coef_im;
          plain[q][1][i] += sample_re * coef_im + sample_im * coef_re;
        end
      end
    end
  end

  a_three_products :
  assert property (@(posedge clk) 1'b1 |-> ##2 sum == $past(plain, 2));

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    tr_beat.valid && !clear ##1 !clear |=> rot_beat.valid);

  a_no_spurious_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rot_beat.valid |-> $past(
      tr_beat.valid, ROT_LAT
  ));
`endif

endmodule
