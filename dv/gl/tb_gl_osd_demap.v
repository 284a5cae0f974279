// =============================================================================
// tb_gl_osd_demap.v : osd_demap netlist leaves reset with known controls
// =============================================================================

`timescale 1ps / 1ps

module tb_gl_osd_demap;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #1250 clk = ~clk;

  // Inputs idle, every flop starts unknown. The stream ports are wider than
  // any build, so their flag bits are found from the netlist's port widths.
  wire [4095:0] idle = 4096'd0;
  wire [4095:0] llr;
  wire [4095:0] sts;
  wire [   5:0] events;

  osd_demap_pnr u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_cfg     (idle),
      .ctl         (idle),
      .cnt         (idle),
      .buf_error   (1'b0),
      .wd_expired  (1'b0),
      .cpr_beat    (idle),
      .llr         (llr),
      .sts         (sts),
      .sf_closed   (events[0]),
      .llr_open    (events[1]),
      .hdr_miss    (events[2]),
      .snr_low     (events[3]),
      .snr_win_done(events[4]),
      .snr_win_pass(events[5]),
      .snr         (),
      .slip_count  ()
  );

  // tvalid leads and tlast ends each stream
  wire [3:0] flags = {llr[$bits(u_dut.llr)-1], llr[0], sts[$bits(u_dut.sts)-1], sts[0]};

  integer errors = 0;
  integer n;

  initial begin
    repeat (2) @(negedge clk);
    $display("before reset: llr tvalid, tlast, sts tvalid, tlast %b, events %b", flags, events);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (n = 0; n < 16; n = n + 1) begin
      @(negedge clk);
      if ((^{flags, events}) === 1'bx) begin
        $display("cycle %0d after reset: llr tvalid, tlast, sts tvalid, tlast %b, events %b", n,
                 flags, events);
        errors = errors + 1;
      end
    end
    if (errors != 0) begin
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
