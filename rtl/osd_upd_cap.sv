// =============================================================================
// osd_upd_cap.sv : engine window capture and reference pairing
// =============================================================================

module osd_upd_cap
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG      = OSD_CFG_DEFAULT,
    parameter type      win_t    = logic,
    parameter type      dd_ref_t = logic
) (
    // rst_n also gates the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic clk,
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Owner decision
    input logic             slot_start,
    input logic             next_valid,
    input logic [CTX_W-1:0] next_ctx,

    // Lanes, padded to the context index range
    input win_t    [MAX_NSC-1:0] win,
    input logic    [MAX_NSC-1:0] win_current,
    input logic    [MAX_NSC-1:0] tap_change,
    input dd_ref_t [MAX_NSC-1:0] dd_ref,
    input logic    [MAX_NSC-1:0] clear,

    // Read port of the slot being served, window one cycle after read_en
    output logic [$clog2(CFG.lead + 1)-1:0] serve_bank,
    input logic read_en,
    input logic [$clog2(CFG.lead + 1)-1:0] read_bank,
    input logic [((CFG.slot_cycles > 1) ? $clog2(CFG.slot_cycles) : 1)-1:0] read_idx,
    output logic read_active,
    output logic [CTX_W-1:0] read_ctx,
    output logic [$clog2(CFG.slot_cycles + 1)-1:0] read_count,
    output logic read_paired,
    output logic [NCO_EPOCH_W-1:0] read_epoch,
    output logic read_current,
    output osd_smp_t [1:0][1:0][CFG.ntaps-1:0] read_win,
    output osd_sym_t [1:0][1:0] read_ref
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned SC = CFG.slot_cycles;
  localparam int unsigned NBANK = CFG.lead + 1;
  localparam int unsigned BANK_W = $clog2(NBANK);
  localparam int unsigned IDX_W = (SC > 1) ? $clog2(SC) : 1;
  localparam int unsigned BUF_N = 1 << IDX_W;
  localparam int unsigned CNT_W_SL = $clog2(SC + 1);
  localparam int unsigned BEATS_SF = SF_SYMBOLS / CFG.p;
  localparam int unsigned WIN_W = $bits(osd_smp_t) * 2 * 2 * CFG.ntaps;
  localparam int unsigned RAM_BANKS = CFG.lead;
  localparam int unsigned RAM_BANK_W = (RAM_BANKS > 1) ? $clog2(RAM_BANKS) : 1;
  localparam int unsigned RAM_ADDR_W = RAM_BANK_W + IDX_W;

  // The served slot and the slot being captured share a RAM bank, which needs
  // a second bank to take the last write of a slot
  if (RAM_BANKS < 2) begin : g_a_lead
    $fatal(1, "osd_upd_cap: lead %0d below 2", CFG.lead);
  end

  // Entry tags and reference, the window is in the RAM
  typedef struct packed {
    osd_sym_t [1:0][1:0]    rref;
    logic [BEAT_IDX_W-1:0]  beat;
    logic [NCO_EPOCH_W-1:0] epoch;
    logic                   framed;
    logic                   paired;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Slot buffers
  // ---------------------------------------------------------------------------
  entry_t [   NBANK-1:0][   BUF_N-1:0] buf_q;
  logic   [   NBANK-1:0]               bank_active_q;
  logic   [   NBANK-1:0][   CTX_W-1:0] bank_ctx_q;
  logic   [   NBANK-1:0][CNT_W_SL-1:0] bank_count_q;
  logic   [   NBANK-1:0][RAM_BANK_W-1:0] bank_ram_q;
  logic   [RAM_BANK_W-1:0]             ram_ptr_q;
  logic   [  BANK_W-1:0]               bank_ptr_q;
  logic                                cap_on_q;
  logic   [   CTX_W-1:0]               cap_ctx_q;

  logic   [  BANK_W-1:0]               next_bank;
  logic   [  BANK_W-1:0]               cap_bank;
  logic                                cap_on;
  logic   [   CTX_W-1:0]               cap_ctx;
  logic   [CNT_W_SL-1:0]               cap_count;
  logic                                cap_we;
  logic   [RAM_BANK_W-1:0]             next_ram;

  assign next_ram   = (ram_ptr_q == RAM_BANK_W'(RAM_BANKS - 1)) ? '0 : ram_ptr_q + 1'b1;

  assign next_bank  = (bank_ptr_q == BANK_W'(NBANK - 1)) ? '0 : bank_ptr_q + 1'b1;
  assign serve_bank = (next_bank == BANK_W'(NBANK - 1)) ? '0 : next_bank + 1'b1;
  assign cap_bank   = slot_start ? next_bank : bank_ptr_q;
  assign cap_on     = slot_start ? next_valid : cap_on_q;
  assign cap_ctx    = slot_start ? next_ctx : cap_ctx_q;
  assign cap_count  = slot_start ? '0 : bank_count_q[cap_bank];
  assign cap_we     = cap_on & win[cap_ctx].valid & ~clear[cap_ctx] & (cap_count < CNT_W_SL'(SC));

  // Pairing, one reference per slot buffer and cycle
  logic [NBANK-1:0]            pair_we;
  logic [NBANK-1:0][IDX_W-1:0] pair_idx;

  always_comb begin
    for (int unsigned b = 0; b < NBANK; b++) begin
      logic [ BEAT_IDX_W-1:0] offset;
      logic                   ref_valid;
      logic [ BEAT_IDX_W-1:0] ref_beat;
      logic [NCO_EPOCH_W-1:0] ref_epoch;
      logic                   ref_framed;
      ref_valid = dd_ref[bank_ctx_q[b]].valid;
      ref_beat = dd_ref[bank_ctx_q[b]].tag.beat_idx;
      ref_epoch = dd_ref[bank_ctx_q[b]].tag.nco_epoch;
      ref_framed = dd_ref[bank_ctx_q[b]].tag.framed;
      offset = (ref_beat - buf_q[b][0].beat) & BEAT_IDX_W'(BEATS_SF - 1);
      pair_idx[b] = offset[IDX_W-1:0];
      pair_we[b]  = bank_active_q[b] & ref_valid & ~clear[bank_ctx_q[b]]
                  & (offset < BEAT_IDX_W'(bank_count_q[b]))
                  & (buf_q[b][pair_idx[b]].beat == ref_beat)
                  & (buf_q[b][pair_idx[b]].epoch == ref_epoch)
                  & (buf_q[b][pair_idx[b]].framed == ref_framed);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_active_q <= '0;
      bank_ctx_q    <= '0;
      bank_count_q  <= '0;
      bank_ram_q    <= '0;
      bank_ptr_q    <= '0;
      ram_ptr_q     <= '0;
      cap_on_q      <= 1'b0;
      cap_ctx_q     <= '0;
    end else begin
      for (int unsigned b = 0; b < NBANK; b++) begin
        if (slot_start && (next_bank == BANK_W'(b))) begin
          bank_active_q[b] <= next_valid & ~clear[next_ctx];
          bank_ctx_q[b]    <= next_ctx;
          bank_count_q[b]  <= cap_we ? CNT_W_SL'(1) : '0;
          bank_ram_q[b]    <= next_ram;
        end else begin
          if (clear[bank_ctx_q[b]]) begin
            bank_active_q[b] <= 1'b0;
          end
          if (cap_we && (cap_bank == BANK_W'(b))) begin
            bank_count_q[b] <= bank_count_q[b] + 1'b1;
          end
        end
      end
      if (slot_start) begin
        bank_ptr_q <= next_bank;
        ram_ptr_q  <= next_ram;
      end
      cap_on_q  <= cap_on & ~clear[cap_ctx];
      cap_ctx_q <= cap_ctx;
    end
  end

  // Entries are qualified by the bank count, so they need no reset
  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NBANK; b++) begin
      for (int unsigned i = 0; i < BUF_N; i++) begin
        if (cap_we && (cap_bank == BANK_W'(b)) && (cap_count == CNT_W_SL'(i))) begin
          buf_q[b][i].beat   <= win[cap_ctx].tag.beat_idx;
          buf_q[b][i].epoch  <= win[cap_ctx].tag.nco_epoch;
          buf_q[b][i].framed <= win[cap_ctx].tag.framed;
          buf_q[b][i].paired <= 1'b0;
        end else if (pair_we[b] && (pair_idx[b] == IDX_W'(i))) begin
          buf_q[b][i].rref   <= dd_ref[bank_ctx_q[b]].ref_rot;
          buf_q[b][i].paired <= 1'b1;
        end
      end
    end
  end

  // A tap change of a context makes every entry it has buffered stale
  logic [NBANK-1:0][BUF_N-1:0] current_q;

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NBANK; b++) begin
      for (int unsigned i = 0; i < BUF_N; i++) begin
        if (cap_we && (cap_bank == BANK_W'(b)) && (cap_count == CNT_W_SL'(i))) begin
          current_q[b][i] <= win_current[cap_ctx];
        end else if (tap_change[bank_ctx_q[b]]) begin
          current_q[b][i] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window RAM, word {RAM bank, entry}
  // ---------------------------------------------------------------------------
  // The RAM holds LEAD banks for the LEAD + 1 tag banks. A slot is captured
  // into the RAM bank of the slot being served, so the write is registered:
  // entry i is read in slot cycle i and rewritten in cycle i + 1 or later.
  logic                  ram_we_q;
  logic [RAM_ADDR_W-1:0] ram_wr_addr_q;
  logic [     WIN_W-1:0] ram_wr_data_q;
  logic [RAM_ADDR_W-1:0] ram_rd_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_we_q <= 1'b0;
    end else begin
      ram_we_q <= cap_we;
    end
  end

  always_ff @(posedge clk) begin
    if (cap_we) begin
      ram_wr_addr_q <= {slot_start ? next_ram : ram_ptr_q, cap_count[IDX_W-1:0]};
      ram_wr_data_q <= win[cap_ctx].win;
    end
  end

  assign ram_rd_addr = {bank_ram_q[read_bank], read_idx};

  osd_ram_1r1w #(
      .CFG   (CFG),
      .WIDTH (WIN_W),
      .DEPTH (RAM_BANKS * BUF_N),
      .ADDR_W(RAM_ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_we_q),
      .wr_addr(ram_wr_addr_q),
      .wr_data(ram_wr_data_q),
      .rd_en  (read_en),
      .rd_addr(ram_rd_addr),
      .rd_data(read_win)
  );

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  assign read_active = bank_active_q[read_bank];
  assign read_ctx    = bank_ctx_q[read_bank];
  assign read_count  = bank_count_q[read_bank];
  assign read_paired = buf_q[read_bank][read_idx].paired;
  assign read_epoch  = buf_q[read_bank][read_idx].epoch;
  assign read_current = current_q[read_bank][read_idx];
  assign read_ref    = buf_q[read_bank][read_idx].rref;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar b = 0; b < NBANK; b++) begin : g_sva_bank
    a_buf_count :
    assert property (@(posedge clk) disable iff (!rst_n) bank_count_q[b] <= CNT_W_SL'(SC));
  end

  // The tag bank being filled is never read
  a_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> (read_bank != cap_bank));

  // A read of the RAM bank being captured is ahead of every write into it
  a_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_en && (bank_ram_q[read_bank] == (slot_start ? next_ram : ram_ptr_q)) |->
      (CNT_W_SL'(read_idx) >= cap_count));
`endif

endmodule
