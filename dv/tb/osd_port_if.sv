// =============================================================================
// osd_port_if.sv : channel, stream and reset signals, largest build
// =============================================================================

// Sized for the largest build (4 subcarriers, 8 symbols per beat), so the
// classes need no parameters. Lanes above NSC and bits above 48P stay zero.
interface osd_port_if (
    input logic clk
);

  // reset and time
  // rst_n starts high, so that its fall at time 0 is an edge for the
  // asynchronous resets, as the fall from X is in a four-state simulator.
  logic                               rst_n = 1'b1;
  logic                               in_reset;  // testbench copy of the reset synchronizer
  longint unsigned                    cycle;

  // channelizer
  logic            [3:0]              in_valid;
  logic            [3:0][ 15:0][17:0] in_x;
  logic            [3:0][ 15:0][17:0] in_y;

  // LLR streams
  logic            [3:0]              llr_tvalid;
  logic            [3:0][383:0]       llr_tdata;
  logic            [3:0][ 10:0]       llr_tuser;
  logic            [3:0]              llr_tlast;

  // status streams
  logic            [3:0]              sts_tvalid;
  logic            [3:0][127:0]       sts_tdata;
  logic            [3:0]              sts_tlast;

  logic                               irq;

endinterface
