// =============================================================================
// tb_osd_regs.sv : osd_regs unit testbench
// =============================================================================

// -----------------------------------------------------------------------------
// Register table from the C header
// -----------------------------------------------------------------------------
import "DPI-C" function int osd_reg_count();
import "DPI-C" function int osd_acq_window_reset_of(int p, int slot_cycles);
import "DPI-C" function int osd_steps_reset_of(int p);
import "DPI-C" function int osd_steps_16qam_reset_of(int p, int ntaps);
import "DPI-C" function int osd_cma_updates_reset_of(int p);
import "DPI-C" function int osd_sync_updates_reset_of(int p);
import "DPI-C" function void osd_reg_info(
  input  int idx,
  output int offset,
  output int reset,
  output int wmask,
  output int access,
  output int ctx
);

typedef enum int {
  ACCESS_RO  = 0,
  ACCESS_RW  = 1,
  ACCESS_SH  = 2,
  ACCESS_W1S = 3,
  ACCESS_W1C = 4,
  ACCESS_TSH = 5
} access_e;

// -----------------------------------------------------------------------------
// APB signals
// -----------------------------------------------------------------------------
interface osd_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

// -----------------------------------------------------------------------------
// APB master
// -----------------------------------------------------------------------------
class apb_master;
  virtual osd_apb_if vif;
  bit                wdata_moves;

  function new(virtual osd_apb_if vif);
    this.vif    = vif;
    wdata_moves = 1'b0;
  endfunction

  function void idle();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endfunction

  // Setup from the next falling edge, access from the one after, then wait
  // for pready and sample just before the rising edge that ends the transfer.
  // With wdata_moves set a read drives new PWDATA in every cycle of its
  // access phase, which APB allows because PWDATA is defined in writes only.
  task transfer(input bit write, input int unsigned addr, input int unsigned wdata,
                input bit [3:0] strb, output int unsigned rdata, output bit err);
    @(negedge vif.clk);
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = 12'(addr);
    vif.pwdata  = wdata;
    vif.pstrb   = write ? strb : 4'h0;
    vif.pprot   = 3'(addr);
    @(negedge vif.clk);
    vif.penable = 1'b1;
    if (wdata_moves && !write) vif.pwdata = ~wdata;
    forever begin
      #4;
      if (vif.pready === 1'b1) break;
      @(negedge vif.clk);
      if (wdata_moves && !write) vif.pwdata = $urandom;
    end
    rdata = vif.prdata;
    err   = vif.pslverr;
    @(posedge vif.clk);
    #1;
    idle();
  endtask
endclass

// -----------------------------------------------------------------------------
// Register model, from the register map and the header
// -----------------------------------------------------------------------------
class regs_model;
  localparam int NCTX = 4;

  int unsigned       offsets                 [   $];
  int unsigned       reset_of[int unsigned];
  int unsigned       wmask_of[int unsigned];
  access_e           access_of[int unsigned];
  int                ctx_of[int unsigned];

  int unsigned       value[int unsigned];
  int unsigned       active[int unsigned];
  int unsigned       table_active            [   3];
  bit                apply                   [NCTX];
  bit                table_apply;
  bit                epoch                   [NCTX];
  int                resets_expected         [NCTX];
  bit          [5:0] int_status              [NCTX];
  bit          [5:0] int_enable              [NCTX];
  bit          [2:0] state                   [NCTX];
  bit                wd                      [NCTX];
  int unsigned       copies;

  function new();
    int count;
    count = osd_reg_count();
    for (int i = 0; i < count; i++) begin
      int offset, rst, wmask, access, ctx;
      osd_reg_info(i, offset, rst, wmask, access, ctx);
      offsets.push_back(offset);
      reset_of[offset]  = rst;
      wmask_of[offset]  = wmask;
      access_of[offset] = access_e'(access);
      ctx_of[offset]    = ctx;
    end
    for (int c = 0; c < NCTX; c++) resets_expected[c] = 0;
    copies = 0;
    reset();
  endfunction

  function void reset();
    foreach (offsets[i]) begin
      value[offsets[i]]  = reset_of[offsets[i]];
      active[offsets[i]] = reset_of[offsets[i]];
    end
    for (int n = 0; n < 3; n++) table_active[n] = reset_of['h010+4*n];
    for (int c = 0; c < NCTX; c++) begin
      apply[c]      = 0;
      epoch[c]      = 0;
      int_status[c] = 0;
      int_enable[c] = 0;
      state[c]      = 0;
      wd[c]         = 0;
    end
    table_apply = 0;
  endfunction

  function bit mapped(int unsigned addr);
    return reset_of.exists(addr & 'hFFC);
  endfunction

  function int unsigned ctx_base(int c);
    return 'h100 * (c + 1);
  endfunction

  function void copy(int c);
    int unsigned ctrl;
    bit [31:0] word;
    foreach (offsets[i]) begin
      if (ctx_of[offsets[i]] == c && access_of[offsets[i]] == ACCESS_SH) begin
        active[offsets[i]] = value[offsets[i]];
      end
    end
    ctrl = ctx_base(c);
    word = value[ctrl];
    if (word[2]) resets_expected[c]++;
    word[2]     = 1'b0;
    value[ctrl] = word;
    apply[c]    = 0;
    epoch[c]    = !epoch[c];
    copies++;
  endfunction

  function void boundary(int c);
    if (apply[c]) copy(c);
  endfunction

  function void take_table();
    if (table_apply) begin
      for (int n = 0; n < 3; n++) table_active[n] = value['h010+4*n];
      table_apply = 0;
    end
  endfunction

  function void set_state(int c, bit [2:0] next);
    if (next == 3'd4 && state[c] != 3'd4) int_status[c][0] = 1'b1;
    if (next == 3'd5 && state[c] != 3'd5) int_status[c][2] = 1'b1;
    state[c] = next;
    if (apply[c] && next == 3'd0) copy(c);
  endfunction

  function bit [31:0] strobe_mask(bit [3:0] strb);
    bit [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // Expected PSLVERR, and the model update of an accepted write
  function bit write(int unsigned addr, int unsigned data, bit [3:0] strb);
    int unsigned        a;
    bit          [31:0] m;
    int                 c;
    a = addr & 'hFFC;
    if (!mapped(a)) return 1;
    m = wmask_of[a] & strobe_mask(strb);
    c = ctx_of[a];
    case (access_of[a])
      ACCESS_RO: return 1;
      ACCESS_SH: begin
        if (apply[c]) return 1;
        value[a] = (value[a] & ~m) | (data & m);
      end
      ACCESS_TSH: begin
        if (table_apply) return 1;
        value[a] = (value[a] & ~m) | (data & m);
      end
      ACCESS_RW: begin
        value[a] = (value[a] & ~m) | (data & m);
        if (c >= 0) int_enable[c] = 6'(value[a]);
      end
      ACCESS_W1S: begin
        if (data[0] && strb[0]) begin
          if (c < 0) begin
            table_apply = 1;
          end else begin
            apply[c] = 1;
            if (state[c] == 3'd0 || wd[c]) copy(c);
          end
        end
      end
      ACCESS_W1C: begin
        int_status[c] = int_status[c] & ~6'(data & m);
      end
      default:   ;
    endcase
    return 0;
  endfunction

  function bit [3:0] irq_status();
    bit [3:0] status;
    for (int c = 0; c < NCTX; c++) status[c] = |(int_status[c] & int_enable[c]);
    return status;
  endfunction

  // Expected read data of a mapped address, status inputs other than the
  // state are held at zero
  function int unsigned read(int unsigned addr);
    int unsigned a;
    int          c;
    a = addr & 'hFFC;
    c = ctx_of[a];
    case (access_of[a])
      ACCESS_W1S: return (c < 0) ? 32'(table_apply) : 32'(apply[c]);
      ACCESS_W1C: return 32'(int_status[c]);
      ACCESS_RO: begin
        if (a == 'h040) return 32'(irq_status());
        if (c >= 0 && a == ctx_base(c) + 'h40) return 32'(state[c]);
        return value[a];
      end
      default: return value[a];
    endcase
  endfunction
endclass

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------
module tb_osd_regs;
  import osd_pkg::*;

  localparam osd_cfg_t CFG = OSD_CFG_DEFAULT;
  localparam int NCTX = 4;

  logic                     clk;
  logic                     rst_n;
  osd_glb_cfg_t             glb_cfg;
  osd_ctx_cfg_t  [NCTX-1:0] ctx_cfg;
  logic          [NCTX-1:0] cfg_epoch;
  logic          [NCTX-1:0] reset_req;
  logic                     table_take;
  osd_lane_evt_t [NCTX-1:0] evt;
  osd_ctx_sts_t  [NCTX-1:0] sts;
  logic                     irq;

  osd_apb_if apb (.clk(clk));

  osd_regs #(
      .CFG(CFG)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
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
      .glb_cfg   (glb_cfg),
      .ctx_cfg   (ctx_cfg),
      .cfg_epoch (cfg_epoch),
      .reset_req (reset_req),
      .table_take(table_take),
      .evt       (evt),
      .sts       (sts),
      .irq       (irq)
  );

  // ---------------------------------------------------------------------------
  // Two-context build, for the build registers and the context page range
  // ---------------------------------------------------------------------------
  localparam osd_cfg_t CFG_TWO = '{nsc: 2, p: 4, ntaps: 7, slot_cycles: 5, lead: 6};

  osd_glb_cfg_t       glb_cfg_two;
  osd_ctx_cfg_t [1:0] ctx_cfg_two;
  logic         [1:0] cfg_epoch_two;
  logic         [1:0] reset_req_two;
  logic               irq_two;

  osd_apb_if apb_two (.clk(clk));

  osd_regs #(
      .CFG(CFG_TWO)
  ) u_dut_two (
      .clk       (clk),
      .rst_n     (rst_n),
      .psel      (apb_two.psel),
      .penable   (apb_two.penable),
      .pwrite    (apb_two.pwrite),
      .paddr     (apb_two.paddr),
      .pwdata    (apb_two.pwdata),
      .pstrb     (apb_two.pstrb),
      .pprot     (apb_two.pprot),
      .prdata    (apb_two.prdata),
      .pready    (apb_two.pready),
      .pslverr   (apb_two.pslverr),
      .glb_cfg   (glb_cfg_two),
      .ctx_cfg   (ctx_cfg_two),
      .cfg_epoch (cfg_epoch_two),
      .reset_req (reset_req_two),
      .table_take(1'b0),
      .evt       (evt[1:0]),
      .sts       (sts[1:0]),
      .irq       (irq_two)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reset request monitor
  // ---------------------------------------------------------------------------
  int reset_pulses[NCTX];
  int copy_cycle  [NCTX];
  int cycle;

  initial begin
    cycle = 0;
    for (int c = 0; c < NCTX; c++) reset_pulses[c] = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int c = 0; c < NCTX; c++) begin
      if (rst_n && reset_req[c]) reset_pulses[c]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Reset release
  // ---------------------------------------------------------------------------
  // Raise rst_n a cycle after an edge and return just after edge R, checking
  // that the outputs stay in reset one edge before it
  task automatic release_reset();
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (apb.pready !== 1'b0 || irq !== 1'b0) fail("outputs one edge before R");
    @(posedge clk);
    #1;
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  apb_master   master;
  apb_master   master_two;
  regs_model   model;
  int unsigned errors;
  int unsigned transfers;
  int unsigned refusals;

  function automatic void fail(string what);
    errors++;
    if (errors < 20) $display("%t mismatch: %s", $time, what);
  endfunction

  task automatic do_write(int unsigned addr, int unsigned data, bit [3:0] strb = 4'hF);
    int unsigned rdata;
    bit          err;
    bit          expected;
    master.transfer(1'b1, addr, data, strb, rdata, err);
    expected = model.write(addr, data, strb);
    transfers++;
    if (err) refusals++;
    if (err !== expected)
      fail($sformatf("write 0x%03h pslverr %b expected %b", addr, err, expected));
  endtask

  task automatic do_read(int unsigned addr, bit wdata_moves = 1'b0);
    int unsigned rdata;
    bit          err;
    master.wdata_moves = wdata_moves;
    master.transfer(1'b0, addr, 0, 4'h0, rdata, err);
    master.wdata_moves = 1'b0;
    transfers++;
    if (!model.mapped(addr)) begin
      if (err !== 1'b1) fail($sformatf("read 0x%03h unmapped without pslverr", addr));
    end else begin
      if (err !== 1'b0) fail($sformatf("read 0x%03h pslverr", addr));
      if (rdata !== model.read(addr)) begin
        fail($sformatf("read 0x%03h data 0x%08h expected 0x%08h", addr, rdata, model.read(addr)));
      end
    end
  endtask

  task automatic check_outputs();
    osd_ctx_cfg_t expected;
    bit [31:0]    w [15];
    repeat (2) @(negedge clk);
    for (int c = 0; c < NCTX; c++) begin
      for (int n = 0; n < 15; n++) begin
        w[n] = model.active.exists(model.ctx_base(c) + 4 * n) ?
            model.active[model.ctx_base(c)+4*n] : 0;
      end
      expected                 = '0;
      expected.enable          = w[0][0];
      expected.mod16           = w[0][1];
      expected.step_cma        = w[2][4:0];
      expected.step_rde        = w[2][12:8];
      expected.step_dd         = w[2][20:16];
      expected.tr_kp           = w[3][4:0];
      expected.tr_ki           = w[3][12:8];
      expected.tr_kp_acq       = w[3][20:16];
      expected.tr_ki_acq       = w[3][28:24];
      expected.cent_kp         = w[4][4:0];
      expected.cent_ki         = w[4][28:24];
      expected.trk_step        = w[4][12:8];
      expected.ft_gain         = w[4][20:16];
      expected.cpr_window      = w[5][5:0];
      expected.slip_pilots     = w[5][11:8];
      expected.miss_limit      = w[5][19:16];
      expected.llr_scale_qpsk  = w[6][7:0];
      expected.hdr_thresh      = w[6][15:8];
      expected.llr_scale_16qam = w[6][23:16];
      expected.snr_thresh      = w[7][15:0];
      expected.cma_thresh      = w[8][15:0];
      expected.cma_updates     = w[9][11:0];
      expected.rde_updates     = w[10][11:0];
      expected.dd_updates      = w[10][27:16];
      expected.sync_thresh     = w[11][6:0];
      expected.ted_window      = w[12][5:0];
      expected.ted_det_shift   = w[12][12:8];
      expected.step_cma_16qam  = w[13][4:0];
      expected.step_dd_16qam   = w[13][20:16];
      expected.trk_step_16qam  = w[13][28:24];
      expected.rot_step        = w[14][4:0];
      expected.rot_leak        = w[14][12:8];
      if (ctx_cfg[c] !== expected)
        fail($sformatf("ctx_cfg[%0d] %p expected %p", c, ctx_cfg[c], expected));
      if (cfg_epoch[c] !== model.epoch[c]) fail($sformatf("cfg_epoch[%0d]", c));
      if (reset_pulses[c] != model.resets_expected[c]) begin
        fail($sformatf(
             "reset_req[%0d] pulses %0d expected %0d", c, reset_pulses[c], model.resets_expected[c]
             ));
      end
    end
    for (int s = 0; s < 16; s++) begin
      bit [31:0] word;
      word = model.table_active[s/8];
      if (glb_cfg.slot_table[s].reserved !== word[4*(s%8)+3]
          || glb_cfg.slot_table[s].ctx !== word[4*(s%8)+:2]) begin
        fail($sformatf("slot_table[%0d]", s));
      end
    end
    for (int c = 0; c < 4; c++) begin
      if (glb_cfg.cap[c] !== model.table_active[2][8*c+:5]) fail($sformatf("cap[%0d]", c));
    end
    if (glb_cfg.backoff_base !== model.value['h020][7:0]
        || glb_cfg.backoff_limit !== model.value['h020][11:8]
        || glb_cfg.acq_window !== model.value['h024][15:0]
        || glb_cfg.watchdog_limit !== model.value['h028][15:0]
        || glb_cfg.foe_limit !== model.value['h02C][15:0]
        || glb_cfg.foe_thresh !== model.value['h030][15:0]
        || glb_cfg.sing_thresh !== model.value['h034][15:0]) begin
      fail("glb_cfg direct fields");
    end
    if (irq !== (|model.irq_status())) fail($sformatf("irq %b", irq));
  endtask

  task automatic check_all_reads();
    foreach (model.offsets[i]) do_read(model.offsets[i]);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  // The cycle after a transfer is left alone, because an OFF context copies
  // in the cycle after the write that sets APPLY
  task automatic set_state(int c, bit [2:0] next);
    @(negedge clk);
    @(negedge clk);
    sts[c].state = osd_lock_e'(next);
    model.set_state(c, next);
  endtask

  // One-cycle loss-of-lock event, the count as osd_ctx shows it after
  task automatic pulse_lol(int c, bit [15:0] count);
    @(negedge clk);
    sts[c].lol = 1'b1;
    model.int_status[c][1] = 1'b1;
    @(negedge clk);
    sts[c].lol = 1'b0;
    sts[c].cnt.lol_count = count;
    model.value[model.ctx_base(c)+'h54] = {count, 16'h0};
  endtask

  // Read INT_STATUS of context c and check the loss-of-lock bit
  task automatic expect_lol_bit(int c, bit expected, string what);
    int unsigned rdata;
    bit          err;
    master.transfer(1'b0, model.ctx_base(c) + 'h60, 0, 4'h0, rdata, err);
    transfers++;
    if (err !== 1'b0 || rdata[1] !== expected) fail(what);
  endtask

  task automatic pulse_boundary(int c);
    @(negedge clk);
    evt[c].sf_boundary = 1'b1;
    model.boundary(c);
    @(negedge clk);
    evt[c].sf_boundary = 1'b0;
  endtask

  task automatic pulse_table_take();
    @(negedge clk);
    table_take = 1'b1;
    model.take_table();
    @(negedge clk);
    table_take = 1'b0;
  endtask

  // Write whose access cycle meets a one-cycle event, chosen by kind:
  // 0 boundary of context c, 1 table_take, 2 slip of context c
  task automatic write_meeting(int unsigned addr, int unsigned data, int kind, int c,
                               output bit err);
    int unsigned rdata;
    fork
      master.transfer(1'b1, addr, data, 4'hF, rdata, err);
      begin
        @(negedge clk);
        @(negedge clk);
        case (kind)
          0: evt[c].sf_boundary = 1'b1;
          1: table_take = 1'b1;
          default: evt[c].slip = 1'b1;
        endcase
        @(negedge clk);
        evt[c].sf_boundary = 1'b0;
        evt[c].slip        = 1'b0;
        table_take         = 1'b0;
      end
    join
    transfers++;
  endtask

  task automatic random_mapped_write();
    int unsigned addr;
    bit [3:0]    strb;
    addr = model.offsets[$urandom_range(0, model.offsets.size()-1)];
    strb = ($urandom_range(0, 3) == 0) ? 4'($urandom_range(0, 15)) : 4'hF;
    do_write(addr, $urandom(), strb);
  endtask

  function automatic int unsigned unmapped_addr();
    int unsigned addr;
    do begin
      addr = $urandom_range(0, 'hFFF);
    end while (model.mapped(
        addr
    ));
    return addr;
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    bit          err;
    int unsigned rdata;

    process::self().srandom(7);
    errors     = 0;
    transfers  = 0;
    refusals   = 0;
    master     = new(apb);
    master_two = new(apb_two);
    master_two.idle();
    model      = new();
    table_take = 1'b0;
    evt        = '0;
    sts        = '0;
    master.idle();
    // A falling edge of rst_n, so the reset flops clear before the first clock
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);

    // First access after reset: rst_n rises after edge R - 2, the setup phase
    // is sampled at R, still in reset, and the access phase at R + 1
    apb.psel    = 1'b1;
    apb.pwrite  = 1'b0;
    apb.paddr   = 12'h000;
    apb.penable = 1'b0;
    #4;
    if (apb.pready !== 1'b0) fail("pready high in reset");
    @(posedge clk);
    #1;
    release_reset();
    apb.penable = 1'b1;
    #3;
    if (apb.pready !== 1'b1 || apb.pslverr !== 1'b0 || apb.prdata !== model.read(0)) begin
      fail("first access after reset");
    end
    @(posedge clk);
    #1;
    master.idle();

    // Reset values and the header table
    check_all_reads();
    check_outputs();
    $display("reset values checked, %0d registers", model.offsets.size());

    // Per-modulation LLR scales and the header threshold, values of the register map
    for (int c = 0; c < NCTX; c++) begin
      if (ctx_cfg[c].llr_scale_qpsk !== 8'd32 || ctx_cfg[c].llr_scale_16qam !== 8'd128
          || ctx_cfg[c].hdr_thresh !== 8'd96 || ctx_cfg[c].sync_thresh !== 7'd48) begin
        fail($sformatf("LLR and SYNC_THRESH reset fields of context %0d", c));
      end
    end
    do_write('h118, 32'hA5C3_7E11);
    do_write('h12C, 32'hFFFF_FF2F);
    do_write('h104, 1);
    pulse_boundary(0);
    check_outputs();
    if (ctx_cfg[0].llr_scale_qpsk !== 8'h11 || ctx_cfg[0].hdr_thresh !== 8'h7E
        || ctx_cfg[0].llr_scale_16qam !== 8'hC3 || ctx_cfg[0].sync_thresh !== 7'h2F) begin
      fail("LLR and SYNC_THRESH fields after a copy");
    end
    do_read('h118);
    do_read('h12C);

    // Two-context build: build registers, default table and page range
    master_two.transfer(1'b0, 'h004, 0, 4'h0, rdata, err);
    if (err || rdata !== 32'h0007_0402) fail($sformatf("BUILD0 of two contexts 0x%08h", rdata));
    master_two.transfer(1'b0, 'h008, 0, 4'h0, rdata, err);
    if (err || rdata !== 32'h0000_0605) fail($sformatf("BUILD1 of two contexts 0x%08h", rdata));
    // ACQ_WINDOW reset follows slot_cycles and p, 410 rounds at P = 4 and five-cycle slots
    if (model.reset_of['h024] !== 32'(osd_acq_window_reset_of(CFG.p, CFG.slot_cycles)))
      fail("ACQ_WINDOW reset of the default build against the header formula");
    master_two.transfer(1'b0, 'h024, 0, 4'h0, rdata, err);
    if (err || rdata !== 32'(osd_acq_window_reset_of(CFG_TWO.p, CFG_TWO.slot_cycles))
        || glb_cfg_two.acq_window !== 16'(osd_acq_window_reset_of(CFG_TWO.p, CFG_TWO.slot_cycles)))
      fail($sformatf("ACQ_WINDOW of two contexts 0x%08h", rdata));
    // CMA steps, settle count and SYNC counts follow p and ntaps
    if (model.reset_of['h108] !== 32'(osd_steps_reset_of(CFG.p))
        || model.reset_of['h134] !== 32'(osd_steps_16qam_reset_of(CFG.p, CFG.ntaps))
        || model.reset_of['h124] !== 32'(osd_cma_updates_reset_of(CFG.p))
        || model.reset_of['h128] !== 32'(osd_sync_updates_reset_of(CFG.p)))
      fail("CMA step, settle and SYNC resets of the default build against the header formulas");
    master_two.transfer(1'b0, 'h208, 0, 4'h0, rdata, err);
    if (err || rdata !== 32'(osd_steps_reset_of(CFG_TWO.p)))
      fail($sformatf("STEPS of two contexts 0x%08h", rdata));
    master_two.transfer(1'b0, 'h234, 0, 4'h0, rdata, err);
    if (err || rdata !== 32'(osd_steps_16qam_reset_of(CFG_TWO.p, CFG_TWO.ntaps)))
      fail($sformatf("STEPS_16QAM of two contexts 0x%08h", rdata));
    master_two.transfer(1'b0, 'h224, 0, 4'h0, rdata, err);
    if (err || rdata !== 32'(osd_cma_updates_reset_of(CFG_TWO.p)))
      fail($sformatf("CMA_UPDATES of two contexts 0x%08h", rdata));
    master_two.transfer(1'b0, 'h228, 0, 4'h0, rdata, err);
    if (err || rdata !== 32'(osd_sync_updates_reset_of(CFG_TWO.p)))
      fail($sformatf("SYNC_UPDATES of two contexts 0x%08h", rdata));
    master_two.transfer(1'b0, 'h010, 0, 4'h0, rdata, err);
    if (err || rdata !== 32'h0000_0098)
      fail($sformatf("SLOT_TABLE0 of two contexts 0x%08h", rdata));
    master_two.transfer(1'b0, 'h214, 0, 4'h0, rdata, err);
    if (err || rdata !== model.reset_of['h114]) fail("context 1 page of two contexts");
    master_two.transfer(1'b0, 'h314, 0, 4'h0, rdata, err);
    if (!err || rdata !== 0) fail("context 2 page of two contexts is mapped");
    master_two.transfer(1'b1, 'h400, 1, 4'hF, rdata, err);
    if (!err) fail("context 3 page of two contexts is mapped");
    if (glb_cfg_two.slot_table[9].reserved !== 1'b1 || glb_cfg_two.slot_table[9].ctx !== 2'd1
        || glb_cfg_two.slot_table[10].reserved !== 1'b0) begin
      fail("default table of two contexts");
    end

    // Writable masks: ones, then zeros, then random, for every register
    sts[0].state = LOCK_CMA;
    sts[1].state = LOCK_CMA;
    model.set_state(0, 3'd1);
    model.set_state(1, 3'd1);
    foreach (model.offsets[i]) begin
      int unsigned addr;
      addr = model.offsets[i];
      if (model.access_of[addr] == ACCESS_W1S) continue;
      do_write(addr, 32'hFFFF_FFFF);
      do_read(addr);
      do_write(addr, 32'h0000_0000);
      do_read(addr);
      do_write(addr, $urandom());
      do_read(addr);
    end
    check_outputs();
    $display("writable masks checked");

    // Unmapped addresses
    for (int n = 0; n < 200; n++) begin
      int unsigned addr;
      addr = unmapped_addr();
      if (n % 2 == 0) do_read(addr);
      else do_write(addr, $urandom());
    end
    check_all_reads();

    // Shadow copy at a boundary, refusal while pending, soft reset
    do_write('h100, 32'h0000_0007);
    do_write('h114, 32'h0000_0510);
    do_write('h104, 32'h1);
    do_read('h104);
    do_write('h114, 32'h0000_0a0a);
    do_write('h100, 32'h0000_0000);
    check_outputs();
    if (ctx_cfg[0].enable !== 1'b0) fail("copy before the boundary");
    pulse_boundary(0);
    check_outputs();
    if (ctx_cfg[0].enable !== 1'b1 || ctx_cfg[0].cpr_window !== 6'h10) fail("boundary copy");
    do_read('h100);
    do_read('h104);

    // APPLY written in the boundary cycle waits for the next boundary
    do_write('h108, 32'h0003_0201);
    write_meeting('h104, 1, 0, 0, err);
    if (err) fail("APPLY write refused");
    err = model.write('h104, 1, 4'hF);
    check_outputs();
    do_read('h104);
    pulse_boundary(0);
    check_outputs();

    // Shadow write in the copy cycle is refused and the copy keeps the old value
    do_write('h11C, 32'h0000_1234);
    do_write('h104, 1);
    write_meeting('h11C, 32'h0000_4321, 0, 0, err);
    if (!err) fail("shadow write in the copy cycle accepted");
    model.boundary(0);
    check_outputs();
    do_read('h11C);

    // OFF and watchdog-expired contexts copy at once
    set_state(1, 3'd0);
    do_write('h200, 32'h0000_0003);
    do_write('h204, 1);
    do_read('h204);
    check_outputs();
    set_state(1, 3'd1);
    @(negedge clk);
    evt[1].wd_expired = 1'b1;
    model.wd[1] = 1'b1;
    model.int_status[1][4] = 1'b1;
    do_write('h200, 32'h0000_0004);
    do_write('h204, 1);
    do_read('h204);
    check_outputs();
    @(negedge clk);
    evt[1].wd_expired = 1'b0;
    model.wd[1] = 1'b0;

    // Slot table and caps wait for table_take
    do_write('h010, 32'h1234_89AB);
    do_write('h018, 32'h0102_0304);
    do_write('h00C, 1);
    do_write('h014, 32'h0);
    do_read('h00C);
    check_outputs();
    pulse_table_take();
    check_outputs();
    do_read('h00C);
    do_write('h014, 32'hAAAA_AAAA);
    write_meeting('h00C, 1, 1, 0, err);
    err = model.write('h00C, 1, 4'hF);
    do_read('h00C);
    check_outputs();
    pulse_table_take();
    check_outputs();

    // Interrupt causes, enables, W1C and irq timing
    for (int c = 0; c < NCTX; c++) do_write(model.ctx_base(c) + 'h60, 32'h3F);
    do_write('h364, 32'h3F);
    check_outputs();
    @(negedge clk);
    evt[2].slip = 1'b1;
    model.int_status[2][5] = 1'b1;
    @(negedge clk);
    evt[2].slip = 1'b0;
    if (irq !== 1'b0) fail("irq one cycle after the cause");
    @(negedge clk);
    if (irq !== 1'b1) fail("irq two cycles after the cause");
    check_outputs();
    do_read('h360);
    do_read('h040);
    write_meeting('h360, 32'h20, 2, 2, err);
    if (err) fail("W1C refused");
    check_outputs();
    do_read('h360);
    do_write('h360, 32'h20);
    check_outputs();
    set_state(2, 3'd4);
    set_state(2, 3'd4);
    set_state(2, 3'd1);
    pulse_lol(2, 16'd1);
    set_state(2, 3'd5);
    @(negedge clk);
    evt[2].buf_error = 1'b1;
    model.int_status[2][3] = 1'b1;
    repeat (3) @(negedge clk);
    evt[2].buf_error = 1'b0;
    check_outputs();
    do_read('h360);
    do_read('h354);
    do_write('h360, 32'h0F);
    do_read('h360);
    do_write('h364, 32'h00);
    check_outputs();
    do_write('h360, 32'h3F);
    for (int c = 0; c < NCTX; c++) do_write(model.ctx_base(c) + 'h64, 32'h3F);
    check_outputs();

    // Loss of lock from the event, not from the counter
    do_write('h360, 32'h3F);
    @(negedge clk);
    sts[2].cnt.lol_count = 16'hFFFE;
    model.value['h354]   = 32'hFFFE_0000;
    repeat (2) @(negedge clk);
    sts[2].cnt.lol_count = 16'hFFFF;
    model.value['h354]   = 32'hFFFF_0000;
    repeat (3) @(negedge clk);
    do_read('h360);
    check_outputs();
    expect_lol_bit(2, 1'b0, "loss of lock raised by a counter step alone");
    pulse_lol(2, 16'hFFFF);
    do_read('h360);
    check_outputs();
    expect_lol_bit(2, 1'b1, "loss of lock with a saturated counter not raised");
    do_write('h360, 32'h02);
    expect_lol_bit(2, 1'b0, "loss-of-lock bit not cleared");
    pulse_lol(2, 16'hFFFF);
    do_read('h360);
    expect_lol_bit(2, 1'b1, "second loss of lock with a saturated counter not raised");
    check_outputs();
    do_write('h360, 32'h3F);
    check_outputs();

    // Random traffic with boundaries, table takes and state changes
    for (int n = 0; n < 4000; n++) begin
      int choice;
      choice = $urandom_range(0, 99);
      if (choice < 35) begin
        random_mapped_write();
      end else if (choice < 60) begin
        do_read(model.offsets[$urandom_range(0, model.offsets.size()-1)]);
      end else if (choice < 68) begin
        if ($urandom_range(0, 1) == 1) do_read(unmapped_addr());
        else do_write(unmapped_addr(), $urandom());
      end else if (choice < 78) begin
        do_write(model.ctx_base($urandom_range(0, NCTX - 1)) + 'h04, $urandom_range(0, 3));
      end else if (choice < 82) begin
        do_write('h00C, 1);
      end else if (choice < 90) begin
        pulse_boundary($urandom_range(0, NCTX - 1));
      end else if (choice < 94) begin
        pulse_table_take();
      end else if (choice < 98) begin
        set_state($urandom_range(0, NCTX - 1), 3'($urandom_range(0, 5)));
      end else begin
        check_outputs();
      end

      // Reset in mid-transfer, the held access completes after release
      if (n % 1000 == 999) begin
        fork
          master.transfer(1'b0, 'h000, 0, 4'h0, rdata, err);
          begin
            @(negedge clk);
            @(negedge clk);
            rst_n = 1'b0;
            model.reset();
            evt = '0;
            sts = '0;
            for (int c = 0; c < NCTX; c++) reset_pulses[c] = model.resets_expected[c];
            #4;
            if (apb.pready !== 1'b0 || irq !== 1'b0 || cfg_epoch !== '0) fail("outputs in reset");
            repeat (3) @(posedge clk);
            #1;
            release_reset();
            if (apb.pready !== 1'b1) fail("pready low after R");
          end
        join
        if (err !== 1'b0 || rdata !== model.read(0)) fail("access held over a reset");
        check_all_reads();
        check_outputs();
        sts[0].state = LOCK_CMA;
        model.set_state(0, 3'd1);
      end
    end
    check_outputs();
    check_all_reads();

    // Reads with PWDATA changing between the setup and the access phase
    foreach (model.offsets[i]) do_read(model.offsets[i], 1'b1);

    $display("%0d transfers, %0d refused, %0d shadow copies, %0d errors", transfers, refusals,
             model.copies, errors);
    if (errors != 0) $fatal(1, "tb_osd_regs failed");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #5000000;
    $fatal(1, "tb_osd_regs: watchdog timeout");
  end

endmodule
