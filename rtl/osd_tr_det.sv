// =============================================================================
// osd_tr_det.sv : clock-tone determinant on one shared multiplier
// =============================================================================

module osd_tr_det #(
    parameter int unsigned ACC_W  = 32,
    parameter int unsigned MANT_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Control
    input logic       active,
    input logic       clear,
    input logic       acquire,
    input logic       parity,
    input logic [4:0] ted_det_shift,

    // Window from the detector sums
    input  logic                         take,
    input  logic signed [8:0][ACC_W-1:0] window,
    output logic                         idle,

    // Vector to the CORDIC
    output logic                     vec_valid,
    output logic                     vec_used,
    output logic                     vec_trace,
    output logic signed [MANT_W-1:0] vec_re,
    output logic signed [MANT_W-1:0] vec_im
);

  localparam int unsigned V_W = ACC_W + 1;
  localparam int unsigned PROD_W = 2 * MANT_W;
  localparam int unsigned DET_W = PROD_W + 2;
  localparam int unsigned EE_W = PROD_W;
  localparam int unsigned TT_W = PROD_W + 1;
  localparam int unsigned SEQ_W = 5;
  localparam int unsigned SEQ_START = 18;
  localparam int unsigned LAST_STEP = 12;
  localparam int unsigned SHIFT_W = $clog2(DET_W + 1);

  // Window value order, as in osd_tr_ted
  localparam int unsigned W_TR = 6;
  localparam int unsigned W_TI = 7;

  // Aligned value order: a1 a2 b1 b2 r i t1 t2 e
  localparam int unsigned A1 = 0;
  localparam int unsigned A2 = 1;
  localparam int unsigned B1 = 2;
  localparam int unsigned B2 = 3;
  localparam int unsigned R = 4;
  localparam int unsigned I = 5;
  localparam int unsigned T1 = 6;
  localparam int unsigned T2 = 7;
  localparam int unsigned E = 8;

  typedef logic signed [V_W-1:0] v_t;
  typedef logic signed [MANT_W-1:0] mant_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [DET_W-1:0] det_t;

  // Position of the highest one, plus one
  function automatic logic [SHIFT_W-1:0] bit_length(input logic [DET_W-1:0] value);
    logic [SHIFT_W-1:0] length;
    length = '0;
    for (int unsigned k = 0; k < DET_W; k++) begin
      if (value[k]) begin
        length = SHIFT_W'(k + 1);
      end
    end
    return length;
  endfunction

  function automatic logic [SHIFT_W-1:0] mant_shift(input logic [SHIFT_W-1:0] length);
    return (length > SHIFT_W'(MANT_W - 1)) ? length - SHIFT_W'(MANT_W - 1) : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (clear || !active) begin
      seq_q <= '0;
    end else if (take) begin
      seq_q <= SEQ_W'(SEQ_START);
    end else if (seq_q != '0) begin
      seq_q <= seq_q - 1'b1;
    end
  end

  assign idle = seq_q == '0;

  // ---------------------------------------------------------------------------
  // Common exponent (w to w + 2)
  // ---------------------------------------------------------------------------
  v_t [8:0] value;

  always_comb begin
    for (int unsigned k = 0; k < 9; k++) begin
      value[k] = v_t'($signed(window[k])) <<< ((k == W_TR || k == W_TI) ? 0 : 1);
    end
  end

  logic  [    V_W-1:0] or_q;
  logic  [SHIFT_W-1:0] shift_q;
  mant_t [        8:0] aligned_q;

  always_ff @(posedge clk) begin
    if (seq_q == SEQ_W'(SEQ_START)) begin
      logic [V_W-1:0] merged;
      merged = '0;
      for (int unsigned k = 0; k < 9; k++) begin
        merged = merged | (value[k] ^ {V_W{value[k][V_W-1]}});
      end
      or_q <= merged;
    end
    if (seq_q == SEQ_W'(SEQ_START - 1)) begin
      shift_q <= mant_shift(bit_length(DET_W'(or_q)));
    end
    if (seq_q == SEQ_W'(SEQ_START - 2)) begin
      for (int unsigned k = 0; k < 9; k++) begin
        aligned_q[k] <= mant_t'($signed(value[k]) >>> shift_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shared multiplier (operands w + 3 to w + 13)
  // ---------------------------------------------------------------------------
  logic  [3:0] step;
  logic        load;
  mant_t       op_a;
  mant_t       op_b;
  mant_t       op_a_q;
  mant_t       op_b_q;
  prod_t       prod_q;

  assign load = (seq_q <= SEQ_W'(SEQ_START - 3)) && (seq_q >= SEQ_W'(SEQ_START - 3 - LAST_STEP));
  assign step = 4'(SEQ_START - 3 - seq_q);

  // Trace of C at the common exponent
  mant_t trace_re;
  mant_t trace_im;

  assign trace_re = mant_t'((prod_t'($signed(
      aligned_q[A1]
  )) + prod_t'($signed(
      aligned_q[A2]
  ))) >>> 1);
  assign trace_im = mant_t'((prod_t'($signed(
      aligned_q[B1]
  )) + prod_t'($signed(
      aligned_q[B2]
  ))) >>> 1);

  always_comb begin
    case (step)
      4'd0:    {op_a, op_b} = {aligned_q[A1], aligned_q[A2]};
      4'd1:    {op_a, op_b} = {aligned_q[B1], aligned_q[B2]};
      4'd2:    {op_a, op_b} = {aligned_q[R], aligned_q[R]};
      4'd3:    {op_a, op_b} = {aligned_q[I], aligned_q[I]};
      4'd4:    {op_a, op_b} = {aligned_q[T1], aligned_q[T1]};
      4'd5:    {op_a, op_b} = {aligned_q[T2], aligned_q[T2]};
      4'd6:    {op_a, op_b} = {aligned_q[R], aligned_q[T1]};
      4'd7:    {op_a, op_b} = {aligned_q[I], aligned_q[T2]};
      4'd8:    {op_a, op_b} = {aligned_q[A1], aligned_q[B2]};
      4'd9:    {op_a, op_b} = {aligned_q[B1], aligned_q[A2]};
      4'd10:   {op_a, op_b} = {aligned_q[E], aligned_q[E]};
      4'd11:   {op_a, op_b} = {trace_re, trace_re};
      default: {op_a, op_b} = {trace_im, trace_im};
    endcase
  end

  always_ff @(posedge clk) begin
    if (load) begin
      op_a_q <= op_a;
      op_b_q <= op_b;
    end
    prod_q <= prod_t'(op_a_q) * prod_t'(op_b_q);
  end

  // ---------------------------------------------------------------------------
  // Determinant and energy (w + 5 to w + 15)
  // ---------------------------------------------------------------------------
  logic [     3:0] acc_step;
  logic            acc_on;
  det_t            prod_wide;
  det_t            re_q;
  det_t            im_q;
  logic [EE_W-1:0] ee_q;
  logic [TT_W-1:0] tt_q;

  assign acc_on = (seq_q <= SEQ_W'(SEQ_START - 5)) && (seq_q >= SEQ_W'(SEQ_START - 5 - LAST_STEP));
  assign acc_step = 4'(SEQ_START - 5 - seq_q);
  assign prod_wide = det_t'(prod_q);

  always_ff @(posedge clk) begin
    if (acc_on) begin
      case (acc_step)
        4'd0:             re_q <= prod_wide;
        4'd1, 4'd2, 4'd3: re_q <= re_q - prod_wide;
        4'd4, 4'd5:       re_q <= re_q + prod_wide;
        4'd6:             im_q <= prod_wide <<< 1;
        4'd7:             im_q <= im_q + (prod_wide <<< 1);
        4'd8, 4'd9:       im_q <= im_q - prod_wide;
        4'd10:            ee_q <= EE_W'(prod_q);
        4'd11:            tt_q <= TT_W'(prod_q);
        default:          tt_q <= tt_q + TT_W'(prod_q);
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Magnitude, threshold and vector (w + 16, w + 17)
  // ---------------------------------------------------------------------------
  logic                final_q;
  logic                mag_valid_q;
  logic  [  DET_W-1:0] mag_q;
  logic  [SHIFT_W-1:0] shift2_q;
  logic                vec_valid_q;
  logic                vec_used_q;
  logic                vec_trace_q;
  mant_t               vec_re_q;
  mant_t               vec_im_q;

  function automatic mant_t neg16(input mant_t operand);
    return (operand == mant_t'(-(1 << (MANT_W - 1)))) ? mant_t'((1 << (MANT_W - 1)) - 1) : -operand;
  endfunction

  function automatic logic [DET_W-1:0] magnitude(input det_t signed_value);
    return signed_value[DET_W-1] ? DET_W'(-signed_value) : DET_W'(signed_value);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_q     <= 1'b0;
      mag_valid_q <= 1'b0;
      vec_valid_q <= 1'b0;
    end else begin
      final_q     <= active && !clear && (seq_q == SEQ_W'(SEQ_START - 5 - LAST_STEP));
      mag_valid_q <= active && !clear && final_q;
      vec_valid_q <= active && !clear && mag_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (final_q) begin
      logic [DET_W-1:0] mag_re;
      logic [DET_W-1:0] mag_im;
      mag_re = magnitude(re_q);
      mag_im = magnitude(im_q);
      mag_q <= (mag_re > mag_im) ? mag_re : mag_im;
      shift2_q <= mant_shift(
          bit_length((re_q ^ {DET_W{re_q[DET_W-1]}}) | (im_q ^ {DET_W{im_q[DET_W-1]}}))
      );
    end
    if (mag_valid_q) begin
      logic use_trace;
      use_trace = acquire && ((DET_W'(tt_q) << 1) >= mag_q);
      vec_used_q  <= mag_q > DET_W'(ee_q >> ted_det_shift);
      vec_trace_q <= use_trace;
      if (use_trace) begin
        vec_re_q <= parity ? neg16(trace_re) : trace_re;
        vec_im_q <= parity ? trace_im : neg16(trace_im);
      end else begin
        vec_re_q <= mant_t'(re_q >>> shift2_q);
        vec_im_q <= mant_t'(im_q >>> shift2_q);
      end
    end
  end

  assign vec_valid = vec_valid_q;
  assign vec_used  = vec_used_q;
  assign vec_trace = vec_trace_q;
  assign vec_re    = vec_re_q;
  assign vec_im    = vec_im_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_seq_range;
    @(posedge clk) disable iff (!rst_n) seq_q <= SEQ_W'(SEQ_START);
  endproperty
  a_seq_range :
  assert property (p_seq_range);

  property p_take_idle;
    @(posedge clk) disable iff (!rst_n) take |-> idle;
  endproperty
  a_take_idle :
  assert property (p_take_idle);

  // The pipeline depth is checked directly
  /* verilator lint_off TICKCOUNT */
  property p_vector_after_take;
    @(posedge clk) disable iff (!rst_n) vec_valid_q |-> $past(
        take, 21
    );
  endproperty
  a_vector_after_take :
  assert property (p_vector_after_take);
  /* verilator lint_on TICKCOUNT */
`endif

endmodule
