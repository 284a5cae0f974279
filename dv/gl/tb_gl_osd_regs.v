// =============================================================================
// tb_gl_osd_regs.v : osd_regs netlist leaves reset with known controls
// =============================================================================

`timescale 1ps / 1ps

module tb_gl_osd_regs;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #1250 clk = ~clk;

  // Inputs idle, every flop starts unknown
  wire [4095:0] idle = 4096'd0;
  wire [  31:0] prdata;
  wire          pready;
  wire          pslverr;
  wire          irq;

  osd_regs u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .psel      (1'b0),
      .penable   (1'b0),
      .pwrite    (1'b0),
      .paddr     (idle[11:0]),
      .pwdata    (idle[31:0]),
      .pstrb     (idle[3:0]),
      .pprot     (idle[2:0]),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .glb_cfg   (),
      .ctx_cfg   (),
      .cfg_epoch (),
      .reset_req (),
      .table_take(1'b0),
      .evt       (idle),
      .sts       (idle),
      .irq       (irq)
  );

  integer errors = 0;
  integer n;

  initial begin
    repeat (2) @(negedge clk);
    $display("before reset: pready %b pslverr %b irq %b", pready, pslverr, irq);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (n = 0; n < 16; n = n + 1) begin
      @(negedge clk);
      if ((^{pready, pslverr, irq}) === 1'bx) begin
        $display("cycle %0d after reset: pready %b pslverr %b irq %b", n, pready, pslverr, irq);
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
