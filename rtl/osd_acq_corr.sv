// =============================================================================
// osd_acq_corr.sv : header match counts of one start
// =============================================================================

module osd_acq_corr (
    input logic clk,

    // Decoded angle indices of the header-long window from this start, 0
    // oldest, bit v of a symbol set when its angle index is v
    input logic [osd_frame_pkg::HDR_SYMBOLS-1:0][3:0] win,

    // Matches per header polarization and quarter turn
    output logic [1:0][3:0][$clog2(osd_frame_pkg::HDR_SYMBOLS+1)-1:0] count
);

  localparam int unsigned HDR_LEN = osd_frame_pkg::HDR_SYMBOLS;
  localparam int unsigned GROUPS = HDR_LEN / 8;
  localparam int unsigned COUNT_W = $clog2(HDR_LEN + 1);

  typedef logic [1:0] angle_t;
  typedef logic [COUNT_W-1:0] count_t;

  function automatic angle_t code_angle(input logic [1:0] code);
    return {code[0], code[1] ^ code[0]};
  endfunction

  function automatic angle_t hdr_angle(input logic pol, input logic [5:0] m);
    return !pol ? code_angle(osd_frame_pkg::HDR_X[m]) : code_angle(osd_frame_pkg::HDR_Y[m]);
  endfunction

  // ---------------------------------------------------------------------------
  // Group counts of eight header symbols, then match counts
  // ---------------------------------------------------------------------------
  // A symbol matches turn r when its angle index is the header's plus r, so
  // each match is one bit of the decoded window. Every symbol matches exactly
  // one quarter turn, so the count of the last turn is the header length less
  // the other three.
  logic   [3:0] part_q [2][3] [GROUPS];
  count_t       count_q[2][3];

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      for (int r = 0; r < 3; r++) begin
        for (int g = 0; g < GROUPS; g++) begin
          logic [3:0] sum;
          sum = '0;
          for (int m = 8 * g; m < 8 * g + 8; m++) begin
            sum = sum + 4'(win[m][angle_t'(hdr_angle(1'(h), 6'(m))+angle_t'(r))]);
          end
          part_q[h][r][g] <= sum;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      for (int r = 0; r < 3; r++) begin
        count_t sum;
        sum = '0;
        for (int g = 0; g < GROUPS; g++) begin
          sum = sum + count_t'(part_q[h][r][g]);
        end
        count_q[h][r] <= sum;
      end
    end
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      count[h][0] = count_q[h][0];
      count[h][1] = count_q[h][1];
      count[h][2] = count_q[h][2];
      count[h][3] = count_t'(HDR_LEN) - count_q[h][0] - count_q[h][1] - count_q[h][2];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The count of the last turn relies on one index per symbol
  for (genvar m = 0; m < HDR_LEN; m++) begin : g_one_hot
    a_one_index :
    assert property (@(posedge clk) !$isunknown(win[m]) |-> $onehot(win[m]));
  end

  // Counts against a direct count of every turn, from the third cycle on
  // because the counts are not reset
  logic [1:0][3:0][COUNT_W-1:0] direct;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int r = 0; r < 4; r++) begin
        direct[h][r] = '0;
        for (int m = 0; m < HDR_LEN; m++) begin
          direct[h][r] += COUNT_W'(win[m][angle_t'(hdr_angle(1'(h), 6'(m))+angle_t'(r))]);
        end
      end
    end
  end

  a_counts :
  assert property (@(posedge clk) 1'b1 |-> ##2 count == $past(direct, 2));
`endif

endmodule
