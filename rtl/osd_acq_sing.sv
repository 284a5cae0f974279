// =============================================================================
// osd_acq_sing.sv : polarization singularity check of one context
// =============================================================================

module osd_acq_sing
  import osd_pkg::*;
#(
    // CFG is kept for the common parameter list and sizes nothing here
    /* verilator lint_off UNUSEDPARAM */
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    input logic           clear,
    input logic    [15:0] sing_thresh,
    input osd_dc_t [ 3:0] dc,
    input logic           check,

    output logic done,
    output logic flag
);

  localparam int unsigned NORM_W = 7;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned MAX_SH = DC_W - NORM_W;
  localparam int unsigned PROD_W = 2 * NORM_W;
  localparam int unsigned DET_W = 16;
  localparam int unsigned NRM_W = 15;

  typedef logic signed [DC_W-1:0] comp_t;
  typedef logic signed [NORM_W-1:0] small_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // Shift that brings a component into -64..63
  function automatic logic [SHIFT_W-1:0] need(input comp_t value);
    logic [SHIFT_W-1:0] result;
    result = SHIFT_W'(MAX_SH);
    for (int s = MAX_SH; s >= 0; s--) begin
      if ((value >>> s) >= -comp_t'(64) && (value >>> s) <= comp_t'(63)) begin
        result = SHIFT_W'(s);
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Capture, components ordered xx, xy, yx, yy with re before im
  // ---------------------------------------------------------------------------
  comp_t                comp_q  [8];
  logic   [SHIFT_W-1:0] shift_q;
  comp_t                hold_q  [8];
  small_t               small_q [8];
  logic   [        7:0] valid_q;

  always_ff @(posedge clk) begin
    if (check) begin
      for (int f = 0; f < 4; f++) begin
        comp_q[2*f]   <= dc[f].re;
        comp_q[2*f+1] <= dc[f].im;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Common shift
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    logic [SHIFT_W-1:0] worst;
    worst = '0;
    for (int n = 0; n < 8; n++) begin
      if (need(comp_q[n]) > worst) begin
        worst = need(comp_q[n]);
      end
    end
    shift_q <= worst;
    hold_q  <= comp_q;
    for (int n = 0; n < 8; n++) begin
      small_q[n] <= small_t'(hold_q[n] >>> shift_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  prod_t                    det_p_q  [8];
  prod_t                    sq_q     [8];
  logic signed [PROD_W+1:0] lvl_q    [4];
  logic        [ NRM_W-1:0] part_q   [4];
  logic signed [ DET_W-1:0] det_re_q;
  logic signed [ DET_W-1:0] det_im_q;
  logic        [ NRM_W-1:0] nx_q;
  logic        [ NRM_W-1:0] ny_q;

  always_ff @(posedge clk) begin
    // xx yy and xy yx, ordered rr, ii, ri, ir
    det_p_q[0] <= small_q[0] * small_q[6];
    det_p_q[1] <= small_q[1] * small_q[7];
    det_p_q[2] <= small_q[0] * small_q[7];
    det_p_q[3] <= small_q[1] * small_q[6];
    det_p_q[4] <= small_q[2] * small_q[4];
    det_p_q[5] <= small_q[3] * small_q[5];
    det_p_q[6] <= small_q[2] * small_q[5];
    det_p_q[7] <= small_q[3] * small_q[4];
    for (int n = 0; n < 8; n++) begin
      sq_q[n] <= small_q[n] * small_q[n];
    end

    lvl_q[0] <= (PROD_W + 2)'(det_p_q[0]) - (PROD_W + 2)'(det_p_q[1]);
    lvl_q[1] <= (PROD_W + 2)'(det_p_q[4]) - (PROD_W + 2)'(det_p_q[5]);
    lvl_q[2] <= (PROD_W + 2)'(det_p_q[2]) + (PROD_W + 2)'(det_p_q[3]);
    lvl_q[3] <= (PROD_W + 2)'(det_p_q[6]) + (PROD_W + 2)'(det_p_q[7]);
    for (int n = 0; n < 4; n++) begin
      part_q[n] <= NRM_W'(sq_q[2*n]) + NRM_W'(sq_q[2*n+1]);
    end

    det_re_q <= DET_W'(lvl_q[0] - lvl_q[1]);
    det_im_q <= DET_W'(lvl_q[2] - lvl_q[3]);
    nx_q     <= part_q[0] + part_q[1];
    ny_q     <= part_q[2] + part_q[3];
  end

  // ---------------------------------------------------------------------------
  // Squares and threshold
  // ---------------------------------------------------------------------------
  logic [2*DET_W-1:0] dr2_q;
  logic [2*DET_W-1:0] di2_q;
  logic [2*NRM_W-2:0] nn_q;
  logic [  2*DET_W:0] dd_q;
  logic [       30:0] th_lo_q;
  logic [       29:0] th_hi_q;

  always_ff @(posedge clk) begin
    dr2_q   <= (2 * DET_W)'(det_re_q * det_re_q);
    di2_q   <= (2 * DET_W)'(det_im_q * det_im_q);
    nn_q    <= (2 * NRM_W - 1)'(nx_q * ny_q);

    dd_q    <= (2 * DET_W + 1)'(dr2_q) + (2 * DET_W + 1)'(di2_q);
    th_lo_q <= sing_thresh * nn_q[14:0];
    th_hi_q <= sing_thresh * nn_q[28:15];
  end

  // ---------------------------------------------------------------------------
  // Valid bits and result
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      done    <= 1'b0;
      flag    <= 1'b0;
    end else begin
      valid_q <= clear ? '0 : {valid_q[6:0], check};
      done    <= valid_q[7] && !clear;
      flag    <= valid_q[7] && !clear
                 && ({dd_q, 16'd0} < (49'({th_hi_q, 15'd0}) + 49'(th_lo_q)));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_flag_with_done;
    @(posedge clk) disable iff (!rst_n) flag |-> done;
  endproperty
  a_flag_with_done :
  assert property (p_flag_with_done);

  property p_done_after_check;
    @(posedge clk) disable iff (!rst_n) done |-> $past(
        check, 9
    );
  endproperty
  a_done_after_check :
  assert property (p_done_after_check);
`endif

endmodule
