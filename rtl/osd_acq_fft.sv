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
  logic   [IDX_W-1:0]      col_next;
  logic   [      7:0]      col_bin;
  cpx_t   [    P-1:0]      mid_base_q;
  logic   [    P-1:0][7:0] mid_exponent;
  logic   [    P-1:0][1:0] mid_quadrant_q;
  cpx_t   [    P-1:0]      mid_data_q;
  cpx_t   [    P-1:0]      mid_tw_q;
  cprod_t [    P-1:0]      mid_prod_q;
  cpx_t   [    P-1:0]      row_in         [P_LOG+1];

  // Column bin at the next advance
  assign col_next = idx_next - IDX_W'(COL_LAT);
  assign col_bin  = bitrev(8'(col_next & IDX_W'(POINTS - 1)), COL_STAGES);

  always_comb begin
    for (int i = 0; i < P; i++) begin
      mid_exponent[i] = 8'(i * col_bin);
    end
  end

  // Quarter-circle entries, read a cycle ahead like those of the columns
  always_ff @(posedge clk) begin
    for (int i = 0; i < P; i++) begin
      mid_base_q[i]     <= twiddle_base(mid_exponent[i][5:0]);
      mid_quadrant_q[i] <= mid_exponent[i][7:6];
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int i = 0; i < P; i++) begin
        mid_data_q[i] <= col_out[i];
        mid_tw_q[i]   <= twiddle_turn(mid_base_q[i], mid_quadrant_q[i]);
        mid_prod_q[i] <= cmul_products(mid_data_q[i], mid_tw_q[i]);
        row_in[0][i]  <= cmul_round(mid_prod_q[i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row transform across the columns
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < P_LOG; s++) begin : g_row
    localparam int unsigned SPAN = P >> (s + 1);

    cpx_t   [P-1:0] bf;
    cpx_t   [P-1:0] tw;
    cpx_t   [P-1:0] data_q;
    cpx_t   [P-1:0] tw_q;
    cprod_t [P-1:0] prod_q;

    always_comb begin
      for (int j = 0; j < P; j++) begin
        int unsigned pos;
        pos = j % (2 * SPAN);
        if (pos < SPAN) begin
          bf[j] = half_sum(row_in[s][j], row_in[s][j+SPAN]);
          tw[j] = twiddle_at(8'd0);
        end else begin
          bf[j] = half_diff(row_in[s][j-SPAN], row_in[s][j]);
          tw[j] = twiddle_at(8'(((pos - SPAN) << s) * POINTS));
        end
      end
    end

    always_ff @(posedge clk) begin
      if (en) begin
        data_q <= bf;
        tw_q   <= tw;
        for (int j = 0; j < P; j++) begin
          prod_q[j]      <= cmul_products(data_q[j], tw_q[j]);
          row_in[s+1][j] <= cmul_round(prod_q[j]);
        end
      end
    end
  end

  assign dout = row_in[P_LOG];

endmodule
