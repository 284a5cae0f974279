// =============================================================================
// osd_acq_div.sv : sequential restoring divider, one bit per cycle
// =============================================================================

module osd_acq_div
  import osd_pkg::*;
#(
    // CFG is kept for the common parameter list and sizes nothing here
    /* verilator lint_off UNUSEDPARAM */
    parameter osd_cfg_t    CFG    = OSD_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned WIDTH  = 33,
    parameter int unsigned Q_BITS = 9
) (
    input logic clk,
    input logic rst_n,

    input logic             start,
    input logic             abort,
    input logic [WIDTH-1:0] num,
    input logic [WIDTH-1:0] den,

    output logic              done,
    output logic [Q_BITS-1:0] quot
);

  localparam int unsigned COUNT_W = $clog2(Q_BITS + 1);

  // num must not exceed den, so the first quotient bit has weight 2^(Q_BITS-1)
  logic [    WIDTH:0] rem_q;
  logic [  WIDTH-1:0] den_q;
  logic               zero_q;
  logic [COUNT_W-1:0] count_q;
  logic [ Q_BITS-1:0] quot_q;
  logic               ge;
  logic [  WIDTH-1:0] diff;

  assign diff = rem_q[WIDTH-1:0] - den_q;
  assign ge   = rem_q >= {1'b0, den_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      done    <= 1'b0;
    end else begin
      done <= 1'b0;
      if (abort) begin
        count_q <= '0;
      end else if (start) begin
        count_q <= COUNT_W'(Q_BITS);
      end else if (count_q != '0) begin
        count_q <= count_q - 1'b1;
        done    <= (count_q == COUNT_W'(1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      rem_q  <= {1'b0, num};
      den_q  <= den;
      zero_q <= (den == '0);
      quot_q <= '0;
    end else if (count_q != '0) begin
      rem_q  <= {(ge ? diff : rem_q[WIDTH-1:0]), 1'b0};
      quot_q <= {quot_q[Q_BITS-2:0], ge};
    end
  end

  assign quot = zero_q ? '0 : quot_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge clk) disable iff (!rst_n) start |-> (count_q == '0) || abort;
  endproperty
  a_start_idle :
  assert property (p_start_idle);

  property p_num_le_den;
    @(posedge clk) disable iff (!rst_n) (start && !abort) |-> (num <= den);
  endproperty
  a_num_le_den :
  assert property (p_num_le_den);
`endif

endmodule
