// =============================================================================
// osd_acq_fft.sv : 256-point FFT taking P samples per advance
// =============================================================================

module osd_acq_fft
  import osd_pkg::*;
  import osd_acq_pkg::*;
#(
    parameter osd_cfg_t    CFG   = OSD_CFG_DEFAULT,
    parameter int unsigned IDX_W = 13
) (
    input  logic             clk,
    input  logic             en,
    input  logic [IDX_W-1:0] idx,
    input  logic [IDX_W-1:0] idx_next,
    input  cpx_t [CFG.p-1:0] din,
    output cpx_t [CFG.p-1:0] dout
);

  localparam int unsigned P = CFG.p;
  localparam int unsigned P_LOG = $clog2(P);
  localparam int unsigned POINTS = FFT_POINTS / P;
  localparam int unsigned COL_STAGES = $clog2(POINTS);
  localparam int unsigned COL_LAT = POINTS - 1 + 3 * COL_STAGES;

  // ---------------------------------------------------------------------------
  // Column transforms
  // ---------------------------------------------------------------------------
  cpx_t [P-1:0] col_out;

  for (genvar i = 0; i < P; i++) begin : g_col
    osd_acq_sdf #(
        .CFG  (CFG),
        .IDX_W(IDX_W)
    ) u_sdf (
        .clk     (clk),
        .en      (en),
        .idx     (idx),
        .idx_next(idx_next),
        .din     (din[i]),
        .dout    (col_out[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Twiddle between the column and row transforms
  // ---------------------------------------------------------------------------
  logic [IDX_W-1:0] col_next;
  logic [      7:0] col_bin;
  cpx_t [    P-1:0] row_in   [P_LOG+1];

  // Column bin at the next advance
  assign col_next = idx_next - IDX_W'(COL_LAT);
  assign col_bin  = bitrev(8'(col_next & IDX_W'(POINTS - 1)), COL_STAGES);

  // Bin times a column number, as shifts and adds
  function automatic logic [7:0] times_column(input logic [7:0] bin, input int unsigned column);
    logic [7:0] result;
    result = '0;
    for (int b = 0; b < P_LOG; b++) begin
      if (column[b]) begin
        result = result + (bin << b);
      end
    end
    return result;
  endfunction

  for (genvar i = 0; i < P; i++) begin : g_mid
    cpx_t data_q;

    always_ff @(posedge clk) begin
      if (en) begin
        data_q <= col_out[i];
      end
    end

    // Column 0 is turned by exponent 0 at every bin
    if (i == 0) begin : g_pass
      cpx_t hold_q;
      cpx_t out_q;

      always_ff @(posedge clk) begin
        if (en) begin
          hold_q <= data_q;
          out_q  <= hold_q;
        end
      end

      assign row_in[0][i] = out_q;
    end else begin : g_mul
      osd_acq_cmul u_cmul (
          .clk      (clk),
          .en       (en),
          .exponent (times_column(col_bin, i)),
          .unit     (1'b0),
          .data_next(col_out[i]),
          .data     (data_q),
          .product  (row_in[0][i])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Row transform across the columns
  // ---------------------------------------------------------------------------
  // Twiddles of the row stages are constants, and those that are a power of
  // -j are turned without a multiplier.
  for (genvar s = 0; s < P_LOG; s++) begin : g_row
    localparam int unsigned SPAN = P >> (s + 1);

    for (genvar j = 0; j < P; j++) begin : g_lane
      localparam int unsigned POS = j % (2 * SPAN);
      localparam int unsigned EXPONENT = (POS < SPAN) ? 0 : ((((POS - SPAN) << s) * POINTS) % 256);

      cpx_t bf;
      cpx_t data_q;

      if (POS < SPAN) begin : g_sum
        assign bf = half_sum(row_in[s][j], row_in[s][j+SPAN]);
      end else begin : g_diff
        assign bf = half_diff(row_in[s][j-SPAN], row_in[s][j]);
      end

      always_ff @(posedge clk) begin
        if (en) begin
          data_q <= bf;
        end
      end

      if (EXPONENT % 64 == 0) begin : g_turn
        cpx_t turned_q;
        cpx_t out_q;

        always_ff @(posedge clk) begin
          if (en) begin
            turned_q <= cmul_turn(data_q, 2'(EXPONENT / 64));
            out_q    <= turned_q;
          end
        end

        assign row_in[s+1][j] = out_q;
      end else begin : g_mul
        osd_acq_cmul u_cmul (
            .clk      (clk),
            .en       (en),
            .exponent (8'(EXPONENT)),
            .unit     (1'b0),
            .data_next(bf),
            .data     (data_q),
            .product  (row_in[s+1][j])
        );
      end
    end
  end

  assign dout = row_in[P_LOG];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_index_ahead :
  assert property (@(posedge clk) 1'b1 ##1 en |-> idx == $past(idx_next));

  a_column_bin :
  assert property (@(posedge clk) !$isunknown(idx_next) |-> col_bin < 8'(POINTS));

  a_controls_known :
  assert property (@(posedge clk) !$isunknown({en, idx, idx_next}));
`endif

endmodule
