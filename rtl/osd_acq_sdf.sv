// =============================================================================
// osd_acq_sdf.sv : radix-2 single-path delay-feedback FFT column
// =============================================================================

module osd_acq_sdf
  import osd_pkg::*;
  import osd_acq_pkg::*;
#(
    parameter osd_cfg_t    CFG    = OSD_CFG_DEFAULT,
    parameter int unsigned IDX_W  = 13
) (
    input  logic             clk,
    input  logic             en,
    input  logic [IDX_W-1:0] idx,
    input  logic [IDX_W-1:0] idx_next,
    input  cpx_t             din,
    output cpx_t             dout
);

  localparam int unsigned POINTS = FFT_POINTS / CFG.p;
  localparam int unsigned STAGES = $clog2(POINTS);
  localparam int unsigned P_LOG = $clog2(CFG.p);

  if (CFG.p != (1 << P_LOG)) begin : g_p_fail
    $fatal(1, "osd_acq_sdf: P is not a power of two");
  end

  // Input offset of a stage, in advances, from the column input
  function automatic int unsigned stage_offset(input int unsigned stage);
    int unsigned offset;
    offset = 0;
    for (int t = 0; t < stage; t++) begin
      offset += (POINTS >> (t + 1)) + 3;
    end
    return offset;
  endfunction

  cpx_t stage_in[STAGES+1];

  assign stage_in[0] = din;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int unsigned SPAN = POINTS >> (s + 1);
    localparam int unsigned SPAN_LOG = $clog2(SPAN);
    localparam int unsigned OFFSET = stage_offset(s);

    logic [IDX_W-1:0] local_idx;
    logic [IDX_W-1:0] local_next;
    logic             second;
    logic [      7:0] exponent;
    cpx_t             head;
    cpx_t             to_next;
    cpx_t             to_line;
    cpx_t             line_q     [SPAN];
    cpx_t             data_q;
    cpx_t             out_q;

    assign local_idx  = idx - IDX_W'(OFFSET);
    assign local_next = idx_next - IDX_W'(OFFSET);
    assign second     = local_idx[SPAN_LOG];
    assign head       = line_q[0];

    // Twiddle exponent of the difference leaving at the next advance
    always_comb begin
      logic [7:0] pos;
      pos      = (SPAN == 1) ? 8'd0 : 8'(local_next & IDX_W'(SPAN - 1));
      exponent = 8'(32'(pos) << (s + P_LOG));
    end

    // Butterfly and delay line
    always_comb begin
      if (second) begin
        to_next = half_sum(head, stage_in[s]);
        to_line = half_diff(head, stage_in[s]);
      end else begin
        to_next = head;
        to_line = stage_in[s];
      end
    end

    always_ff @(posedge clk) begin
      if (en) begin
        for (int i = 0; i < int'(SPAN) - 1; i++) begin
          line_q[i] <= line_q[i+1];
        end
        line_q[SPAN-1] <= to_line;
        data_q         <= to_next;
      end
    end

    // The last two stages only turn by 1 or -j, which needs no multiplier
    if (SPAN <= 2) begin : g_turn
      logic [1:0] quadrant_q;
      logic [1:0] turn_q;
      cpx_t       turned_q;

      // The exponent is 0 or 64 here
      always_ff @(posedge clk) begin
        quadrant_q <= 2'(exponent >> 6);
      end

      always_ff @(posedge clk) begin
        if (en) begin
          turn_q   <= second ? 2'd0 : quadrant_q;
          turned_q <= cmul_turn(data_q, turn_q);
          out_q    <= turned_q;
        end
      end
    end else begin : g_mul
      osd_acq_cmul u_cmul (
          .clk      (clk),
          .en       (en),
          .exponent (exponent),
          .unit     (second),
          .data_next(to_next),
          .data     (data_q),
          .product  (out_q)
      );
    end

    assign stage_in[s+1] = out_q;
  end

  assign dout = stage_in[STAGES];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The twiddles are read a cycle ahead, so the index of an advance must be
  // the next index of the cycle before
  a_index_step :
  assert property (@(posedge clk) idx_next == idx + IDX_W'(en));

  a_index_ahead :
  assert property (@(posedge clk) 1'b1 ##1 en |-> idx == $past(idx_next));

  a_controls_known :
  assert property (@(posedge clk) !$isunknown({en, idx, idx_next}));

  for (genvar s = 0; s < STAGES; s++) begin : g_check
    if (POINTS >> (s + 1) <= 2) begin : g_turn
      a_turn_exponent :
      assert property (@(posedge clk) g_stage[s].exponent == 8'd0 || g_stage[s].exponent == 8'd64);
    end
  end
`endif

endmodule
