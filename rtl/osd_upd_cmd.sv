// =============================================================================
// osd_upd_cmd.sv : tap commands of one context
// =============================================================================

module osd_upd_cmd
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    // Clock and reset of the assertions, the commands are combinational
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pending commands, spike one tap later on odd sample parity
    input logic       init,
    input logic       odd,
    input logic       orth,
    input logic [1:0] shift_row,
    // Held tap centroid past the middle of the span
    input logic       late,

    input  osd_mtap_t [3:0][CFG.ntaps-1:0] taps,
    output osd_mtap_t [3:0][CFG.ntaps-1:0] result
);

  localparam int unsigned NTAPS = CFG.ntaps;
  localparam int CENTRE = 2 * (NTAPS / 4);
  // Mirror about the centre tap, not the array middle, so X and Y keep one delay
  localparam int MIRROR = 2 * CENTRE;

  localparam logic signed [MTAP_W-1:0] SPIKE = 24'sh400000;
  localparam logic signed [MTAP_W-1:0] MTAP_MAX = 24'sh7fffff;
  localparam logic signed [MTAP_W-1:0] MTAP_MIN = 24'sh800000;

  typedef osd_mtap_t [3:0][NTAPS-1:0] taps_t;

  function automatic logic signed [MTAP_W-1:0] neg24(input logic signed [MTAP_W-1:0] value);
    return (value == MTAP_MIN) ? MTAP_MAX : -value;
  endfunction

  // Row shift direction, delay the early row or advance the other one
  logic [1:0] delay_row;
  logic [1:0] advance_row;

  assign delay_row   = late ? 2'b00 : shift_row;
  assign advance_row = late ? {shift_row[0], shift_row[1]} : 2'b00;

  // Commands in their fixed order: init, orth, shift
  always_comb begin
    taps_t start;
    taps_t orthed;
    if (init) begin
      start = '0;
      start[0][CENTRE+int'(odd)].re = SPIKE;
      start[3][CENTRE+int'(odd)].re = SPIKE;
    end else begin
      start = taps;
    end
    orthed = start;
    if (orth) begin
      orthed[2] = '0;
      orthed[3] = '0;
      for (int k = 0; k <= MIRROR; k++) begin
        orthed[2][k].re = neg24(start[1][MIRROR-k].re);
        orthed[2][k].im = start[1][MIRROR-k].im;
        orthed[3][k].re = start[0][MIRROR-k].re;
        orthed[3][k].im = neg24(start[0][MIRROR-k].im);
      end
    end
    result = orthed;
    for (int unsigned row = 0; row < 2; row++) begin
      if (delay_row[row]) begin
        for (int unsigned part = 0; part < 2; part++) begin
          result[2*row+part] = '0;
          for (int k = 2; k < NTAPS; k++) begin
            result[2*row+part][k] = orthed[2*row+part][k-2];
          end
        end
      end else if (advance_row[row]) begin
        for (int unsigned part = 0; part < 2; part++) begin
          result[2*row+part] = '0;
          for (int k = 0; k < NTAPS - 2; k++) begin
            result[2*row+part][k] = orthed[2*row+part][k+2];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic commanded;

  assign commanded = init | orth | (shift_row != 2'b00);

  // Taps pass unchanged without a command
  a_cmd_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !commanded |-> (result == taps));

  // The spike alone after an init
  a_cmd_spike :
  assert property (@(posedge clk) disable iff (!rst_n)
    init && !orth && (shift_row == 2'b00) |->
      (result[0][CENTRE+int'(odd)] == {SPIKE, MTAP_W'(0)})
      && (result[3][CENTRE+int'(odd)] == {SPIKE, MTAP_W'(0)})
      && (result[1] == '0) && (result[2] == '0));

  // A row shift moves a row by one symbol and empties the taps it leaves
  for (genvar row = 0; row < 2; row++) begin : g_sva_row
    a_cmd_delay_edge :
    assert property (@(posedge clk) disable iff (!rst_n)
      delay_row[row] |-> (result[2*row][0] == '0) && (result[2*row][1] == '0)
                         && (result[2*row+1][0] == '0) && (result[2*row+1][1] == '0));

    a_cmd_advance_edge :
    assert property (@(posedge clk) disable iff (!rst_n)
      advance_row[row] |-> (result[2*row][NTAPS-1] == '0) && (result[2*row][NTAPS-2] == '0)
                           && (result[2*row+1][NTAPS-1] == '0)
                           && (result[2*row+1][NTAPS-2] == '0));

    // The early row is delayed unless the centroid is late
    a_cmd_direction :
    assert property (@(posedge clk) disable iff (!rst_n)
      shift_row[row] && !init && !orth |->
        (late ? (result[2-2*row][0] == taps[2-2*row][2]) : (result[2*row][2] == taps[2*row][0])));
  end
`endif

endmodule
