// =============================================================================
// tb_gl_osd_top.v : osd_top netlist leaves reset with known controls
// =============================================================================

`timescale 1ps / 1ps

module tb_gl_osd_top;

  // Checked cycles after rst_n rises
  localparam integer CHECKED = 32;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #1250 clk = ~clk;

  // APB master, idle until the read at the end
  reg         psel = 1'b0;
  reg         penable = 1'b0;
  reg  [11:0] paddr = 12'd0;

  // Inputs idle, every flop starts unknown. The netlist is the layout build
  // with one subcarrier, so every stream control is one bit.
  wire [4095:0] idle = 4096'd0;
  wire [  31:0] prdata;
  wire          pready;
  wire          pslverr;
  wire          irq;
  wire          llr_tvalid;
  wire          llr_tlast;
  wire          sts_tvalid;
  wire          sts_tlast;

  osd_top u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (1'b0),
      .paddr     (paddr),
      .pwdata    (32'd0),
      .pstrb     (4'd0),
      .pprot     (3'd0),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .in_valid  (1'b0),
      .in_x      (idle[$bits(u_dut.in_x)-1:0]),
      .in_y      (idle[$bits(u_dut.in_y)-1:0]),
      .llr_tvalid(llr_tvalid),
      .llr_tdata (),
      .llr_tuser (),
      .llr_tlast (llr_tlast),
      .sts_tvalid(sts_tvalid),
      .sts_tdata (),
      .sts_tlast (sts_tlast),
      .irq       (irq)
  );

  wire [6:0] controls = {llr_tvalid, llr_tlast, sts_tvalid, sts_tlast, pready, pslverr, irq};

  integer errors = 0;
  integer n;

  task show(input [8*24-1:0] when);
    $display("%0s: llr tvalid %b tlast %b, sts tvalid %b tlast %b, pready %b pslverr %b irq %b",
             when, llr_tvalid, llr_tlast, sts_tvalid, sts_tlast, pready, pslverr, irq);
  endtask

  initial begin
    repeat (2) @(negedge clk);
    show("before reset");
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    show("in reset");
    if ((^controls) === 1'bx || {llr_tvalid, sts_tvalid, pready, pslverr, irq} != 5'b0) begin
      $display("in reset: a control output is unknown or high");
      errors = errors + 1;
    end
    rst_n = 1'b1;

    // Known in every cycle, quiet, and PREADY from the second rising edge on
    for (n = 0; n < CHECKED; n = n + 1) begin
      @(negedge clk);
      if ((^controls) === 1'bx) begin
        $display("cycle %0d after reset: a control output is unknown", n);
        show("  outputs");
        errors = errors + 1;
      end else if ({llr_tvalid, sts_tvalid, pslverr, irq} != 4'b0 || pready !== (n >= 1)) begin
        $display("cycle %0d after reset: a control output has the wrong value", n);
        show("  outputs");
        errors = errors + 1;
      end
    end

    // One read of the first register, which must complete with known data
    psel = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    if (pready !== 1'b1 || pslverr !== 1'b0 || (^prdata) === 1'bx) begin
      $display("read after reset: pready %b pslverr %b prdata %h", pready, pslverr, prdata);
      errors = errors + 1;
    end
    psel    = 1'b0;
    penable = 1'b0;
    @(negedge clk);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
