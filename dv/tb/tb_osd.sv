// =============================================================================
// tb_osd.sv : osd_top testbench top
// =============================================================================

module tb_osd #(
    parameter int NSC         = 4,
    parameter int P           = 8,
    parameter int NTAPS       = 11,
    parameter int SLOT_CYCLES = 16,
    parameter int LEAD        = 4
);

  timeunit 1ps; timeprecision 1ps;

  import osd_pkg::*;
  import osd_tb_pkg::*;

  localparam osd_cfg_t CFG = '{
      nsc: NSC,
      p: P,
      ntaps: NTAPS,
      slot_cycles: SLOT_CYCLES,
      lead: LEAD
  };
  localparam int BEATS_PER_SF = SF_SYMBOLS / P;
  localparam int CLK_PERIOD = 2500;

  // ---------------------------------------------------------------------------
  // Clock, cycle count and reset synchronizer copy
  // ---------------------------------------------------------------------------
  // The clock starts low. From a random 1 it would fall at time 0, and rise
  // in the design's copies of clk that start low, clocking it before reset.
  logic clk = 1'b0;

  osd_apb_if apb (.clk(clk));
  osd_port_if port (.clk(clk));

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  initial port.cycle = 0;
  always @(posedge clk) port.cycle <= port.cycle + 1;

  // The specification releases the logic at the second rising edge after
  // rst_n rises, so two flops give the window in which the ports are quiet.
  logic [1:0] reset_sync;

  always_ff @(posedge clk or negedge port.rst_n) begin
    if (!port.rst_n) reset_sync <= 2'b00;
    else reset_sync <= {reset_sync[0], 1'b1};
  end

  assign port.in_reset = !reset_sync[1];

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  osd_in_smp_t [NSC-1:0][      2*P-1:0] dut_in_x;
  osd_in_smp_t [NSC-1:0][      2*P-1:0] dut_in_y;
  logic        [NSC-1:0][P*8*LLR_W-1:0] dut_llr_tdata;
  logic        [NSC-1:0][        P+2:0] dut_llr_tuser;
  logic        [NSC-1:0]                dut_llr_tvalid;
  logic        [NSC-1:0]                dut_llr_tlast;
  logic        [NSC-1:0]                dut_sts_tvalid;
  osd_status_t [NSC-1:0]                dut_sts_tdata;
  logic        [NSC-1:0]                dut_sts_tlast;

  for (genvar c = 0; c < NSC; c++) begin : g_lane_map
    for (genvar s = 0; s < 2 * P; s++) begin : g_sample
      assign dut_in_x[c][s] = port.in_x[c][s];
      assign dut_in_y[c][s] = port.in_y[c][s];
    end
    assign port.llr_tvalid[c] = dut_llr_tvalid[c];
    assign port.llr_tdata[c]  = 384'(dut_llr_tdata[c]);
    assign port.llr_tuser[c]  = 11'(dut_llr_tuser[c]);
    assign port.llr_tlast[c]  = dut_llr_tlast[c];
    assign port.sts_tvalid[c] = dut_sts_tvalid[c];
    assign port.sts_tdata[c]  = dut_sts_tdata[c];
    assign port.sts_tlast[c]  = dut_sts_tlast[c];
  end
  for (genvar c = NSC; c < 4; c++) begin : g_lane_unused
    assign port.llr_tvalid[c] = 1'b0;
    assign port.llr_tdata[c]  = '0;
    assign port.llr_tuser[c]  = '0;
    assign port.llr_tlast[c]  = 1'b0;
    assign port.sts_tvalid[c] = 1'b0;
    assign port.sts_tdata[c]  = '0;
    assign port.sts_tlast[c]  = 1'b0;
  end

  // A netlist has its configuration built in and no parameter
`ifdef OSD_TB_NETLIST
  osd_top dut (
`else
  osd_top #(
      .CFG(CFG)
  ) dut (
`endif
      .clk       (clk),
      .rst_n     (port.rst_n),
      .psel      (apb.psel),
      .penable   (apb.penable),
      .pwrite    (apb.pwrite),
      .paddr     (apb.paddr),
      .pwdata    (apb.pwdata),
      .pstrb     (apb.pstrb),
      .pprot     (apb.pprot),
      .prdata    (apb.prdata),
      .pready    (apb.pready),
      .pslverr   (apb.pslverr),
      .in_valid  (port.in_valid[NSC-1:0]),
      .in_x      (dut_in_x),
      .in_y      (dut_in_y),
      .llr_tvalid(dut_llr_tvalid),
      .llr_tdata (dut_llr_tdata),
      .llr_tuser (dut_llr_tuser),
      .llr_tlast (dut_llr_tlast),
      .sts_tvalid(dut_sts_tvalid),
      .sts_tdata (dut_sts_tdata),
      .sts_tlast (dut_sts_tlast),
      .irq       (port.irq)
  );

  osd_stream_dump #(.CFG(CFG)) u_stream_dump (.port(port));

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  osd_tb_cfg cfg;
  osd_test   test;

  initial begin
    port.rst_n = 1'b0;
    cfg = new(NSC, P, NTAPS, SLOT_CYCLES, LEAD);
    test = new(cfg, apb, port);
    // The interfaces' copies of clk settle from their random start values at
    // time 0, which can be a falling edge, so the test starts 1 ps later and
    // counts no edge there.
    #1;
    test.run();
    if (osd_log::errors != 0) $fatal(1, "TEST FAILED with %0d errors", osd_log::errors);
    $display("TEST PASSED");
    $finish;
  end

  // Holds lol_count of context 0 at 65,535 between osd_ctx and its readers,
  // because saturating it by 65,535 real losses would take hours.
  bit lol_forced = 1'b0;

  always @(negedge clk) begin
    if (!lol_forced && test != null && test.force_lol_saturated) begin
`ifdef OSD_TB_NETLIST
      $fatal(1, "the lol_count force needs the RTL of osd_ctx");
`else
      force dut.u_ctx.cnt[0].lol_count = '1;
      lol_forced = 1'b1;
`endif
    end
  end

  // cycle watchdog
  longint unsigned max_cycles;

  initial begin
    max_cycles = 200_000;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    wait (port.cycle >= max_cycles);
    $fatal(1, "watchdog: test still running after %0d cycles", max_cycles);
  end

  // ---------------------------------------------------------------------------
  // Port assertions
  // ---------------------------------------------------------------------------
  // Quiet ports in reset, from the second edge on. A register cleared by a
  // synchronized reset whose flop starts low sees no falling edge at time 0
  // in a two-state simulation, so it holds its random start value up to the
  // first edge, where a four-state simulation would have cleared it.
  a_reset_quiet :
  assert property (@(posedge clk) port.in_reset && port.cycle != 0 |->
      !apb.pready && port.llr_tvalid == '0 && port.sts_tvalid == '0 && !port.irq)
  else
    $error(
        "output valid or PREADY high in reset (pready %b, llr_tvalid %b, sts_tvalid %b, irq %b)",
        $sampled(apb.pready), $sampled(port.llr_tvalid), $sampled(port.sts_tvalid),
        $sampled(port.irq)
    );

  // APB master side, checks the testbench itself
  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (port.in_reset)
      apb.psel && !apb.penable |=> apb.psel && apb.penable)
  else $error("APB setup phase not followed by the access phase");

  a_apb_hold :
  assert property (@(posedge clk) disable iff (port.in_reset)
      apb.psel && apb.penable && !apb.pready |=>
      apb.psel && apb.penable && $stable(
      apb.paddr
  ) && $stable(
      apb.pwrite
  ) && $stable(
      apb.pwdata
  ))
  else $error("APB access phase changed while waiting");

  // APB slave side
  // PREADY is the synchronized reset, so every access completes at once
  a_apb_ready :
  assert property (@(posedge clk) !port.in_reset |-> apb.pready)
  else $error("PREADY low out of reset");

  // LLR framing and status, per lane
  for (genvar c = 0; c < NSC; c++) begin : g_lane_check
    logic                llr_open;
    int unsigned         llr_next;
    logic        [P-1:0] llr_payload;
    logic                llr_sof;
    logic                llr_cut;

    assign llr_payload = port.llr_tuser[c][P-1:0];
    assign llr_sof     = port.llr_tuser[c][P+1];
    assign llr_cut     = port.llr_tuser[c][P+2];

    always_ff @(posedge clk or negedge port.rst_n) begin
      if (!port.rst_n) begin
        llr_open <= 1'b0;
        llr_next <= 0;
      end else if (port.llr_tvalid[c]) begin
        llr_open <= !port.llr_tlast[c];
        llr_next <= llr_sof ? 1 : llr_next + 1;
      end
    end

    a_llr_sof_first :
    assert property (@(posedge clk) disable iff (port.in_reset)
        port.llr_tvalid[c] && !llr_open |-> llr_sof && !llr_cut)
    else $error("lane %0d: LLR superframe does not start with sof", c);

    a_llr_sof_only_first :
    assert property (@(posedge clk) disable iff (port.in_reset)
        port.llr_tvalid[c] && llr_open |-> !llr_sof)
    else $error("lane %0d: sof inside an open superframe", c);

    a_llr_tlast :
    assert property (@(posedge clk) disable iff (port.in_reset)
        port.llr_tvalid[c] && port.llr_tlast[c] |->
        llr_cut || (llr_sof ? 0 : llr_next) == BEATS_PER_SF - 1)
    else $error("lane %0d: TLAST away from the last beat of a superframe", c);

    a_llr_last_beat :
    assert property (@(posedge clk) disable iff (port.in_reset)
        port.llr_tvalid[c] && !llr_sof && !llr_cut && llr_next == BEATS_PER_SF - 1 |->
        port.llr_tlast[c])
    else $error("lane %0d: last beat of a superframe without TLAST", c);

    a_llr_cut :
    assert property (@(posedge clk) disable iff (port.in_reset)
        port.llr_tvalid[c] && llr_cut |->
        port.llr_tlast[c] && llr_payload == '0 && port.llr_tdata[c] == '0)
    else $error("lane %0d: closing beat malformed", c);

    // a superframe closed by a clear may end with the context OFF and no
    // status beat, so only whole superframes are held to this
    a_sts_after_last :
    assert property (@(posedge clk) disable iff (port.in_reset)
        port.llr_tvalid[c] && port.llr_tlast[c] && !llr_cut |=> port.sts_tvalid[c])
    else $error("lane %0d: no status beat one cycle after TLAST", c);

    a_sts_tlast :
    assert property (@(posedge clk) disable iff (port.in_reset)
        port.sts_tvalid[c] |-> port.sts_tlast[c])
    else $error("lane %0d: status beat without TLAST", c);

    a_sts_not_in_sf :
    assert property (@(posedge clk) disable iff (port.in_reset) port.sts_tvalid[c] |-> !llr_open)
    else $error("lane %0d: status beat inside an open LLR superframe", c);
  end

endmodule
