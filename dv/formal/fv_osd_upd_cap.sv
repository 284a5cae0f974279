// =============================================================================
// fv_osd_upd_cap.sv : engine capture buffer isolation and pairing
// =============================================================================

module fv_osd_upd_cap
  import osd_pkg::*;
#(
    parameter int unsigned SLOT_CYCLES = 2,
    parameter int unsigned LEAD        = 2,
    parameter int unsigned ISO         = 1,
    // 0 isolation miter, 1 pairing with in-order beats, 2 pairing across a beat jump
    parameter int unsigned MODE        = 0,
    // reference delay behind its window, in cycles
    parameter int unsigned REF_DELAY   = 3,
    // payload bits left free, the rest tied to zero
    parameter int unsigned DATA_BITS   = 2
) (
    input logic clk,
    input logic rst_n,
    input logic next_valid,
    input logic [CTX_W-1:0] next_ctx,
    input logic [MAX_NSC-1:0] win_valid,
    input logic [MAX_NSC-1:0][BEAT_IDX_W-1:0] win_beat,
    input logic [MAX_NSC-1:0][NCO_EPOCH_W-1:0] win_epoch,
    input logic [MAX_NSC-1:0] win_current,
    input logic [MAX_NSC-1:0] tap_change,
    input logic [MAX_NSC-1:0][2*2*7*2*SMP_W-1:0] win_data,
    input logic [MAX_NSC-1:0] ref_valid,
    input logic [MAX_NSC-1:0][BEAT_IDX_W-1:0] ref_beat,
    input logic [MAX_NSC-1:0][NCO_EPOCH_W-1:0] ref_epoch,
    input logic [MAX_NSC-1:0][2*2*2*SYM_W-1:0] ref_data,
    input logic [MAX_NSC-1:0] clear,
    input logic iso_win_valid,
    input logic [BEAT_IDX_W-1:0] iso_win_beat,
    input logic [NCO_EPOCH_W-1:0] iso_win_epoch,
    input logic iso_ref_valid,
    input logic [BEAT_IDX_W-1:0] iso_ref_beat,
    input logic [NCO_EPOCH_W-1:0] iso_ref_epoch,
    input logic iso_clear,
    input logic iso_win_current,
    input logic iso_tap_change,
    input logic [$clog2(LEAD + 1)-1:0] read_bank,
    input logic [((SLOT_CYCLES > 1) ? $clog2(SLOT_CYCLES) : 1)-1:0] read_idx
);

  localparam osd_cfg_t CFG = '{
      nsc: MAX_NSC,
      p: 2,
      ntaps: 7,
      slot_cycles: SLOT_CYCLES,
      lead: LEAD
  };
  localparam int unsigned SC = SLOT_CYCLES;
  localparam int unsigned NBANK = LEAD + 1;
  localparam int unsigned BANK_W = $clog2(NBANK);
  localparam int unsigned IDX_W = (SC > 1) ? $clog2(SC) : 1;
  localparam int unsigned BUF_N = 1 << IDX_W;
  localparam int unsigned CNT_W_SL = $clog2(SC + 1);
  localparam int unsigned RAM_BANK_W = (LEAD > 1) ? $clog2(LEAD) : 1;
  localparam int unsigned RAM_ADDR_W = RAM_BANK_W + IDX_W;
  localparam int unsigned WIN_W = 2 * 2 * 7 * 2 * SMP_W;
  localparam int unsigned REF_W = 2 * 2 * 2 * SYM_W;
  localparam int unsigned WIN_BITS = (DATA_BITS < WIN_W) ? DATA_BITS : WIN_W;
  localparam int unsigned REF_BITS = (DATA_BITS < REF_W) ? DATA_BITS : REF_W;

  `include "osd_types.svh"

  // ---------------------------------------------------------------------------
  // Reset in the first cycle, slot starts every SC cycles
  // ---------------------------------------------------------------------------
  logic             init_q = 1'b1;
  logic [IDX_W-1:0] cyc_q;
  logic             slot_start;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc_q <= '0;
    end else if (32'(cyc_q) == SC - 1) begin
      cyc_q <= '0;
    end else begin
      cyc_q <= cyc_q + 1'b1;
    end
  end

  assign slot_start = (cyc_q == '0);

  // ---------------------------------------------------------------------------
  // Lane streams
  // ---------------------------------------------------------------------------
  // In the pairing modes every reference is its window delayed by REF_DELAY
  logic [MAX_NSC-1:0]                 seen_q;
  logic [MAX_NSC-1:0]                 jumped_q;
  logic [MAX_NSC-1:0][BEAT_IDX_W-1:0] last_q;
  logic [MAX_NSC-1:0]                 in_order;
  logic        [REF_DELAY-1:0][MAX_NSC-1:0]                  dly_valid_q;
  logic        [REF_DELAY-1:0][MAX_NSC-1:0][ BEAT_IDX_W-1:0] dly_beat_q;
  logic        [REF_DELAY-1:0][MAX_NSC-1:0][NCO_EPOCH_W-1:0] dly_epoch_q;
  logic        [REF_DELAY-1:0][MAX_NSC-1:0]                  dly_framed_q;
  osd_win_t    [  MAX_NSC-1:0]                               a_win;
  osd_win_t    [  MAX_NSC-1:0]                               b_win;
  osd_dd_ref_t [  MAX_NSC-1:0]                               a_ref;
  osd_dd_ref_t [  MAX_NSC-1:0]                               b_ref;
  logic        [  MAX_NSC-1:0]                               b_clear;
  logic        [  MAX_NSC-1:0]                               b_current;
  logic        [  MAX_NSC-1:0]                               b_change;

  always_ff @(posedge clk) begin
    dly_valid_q[0] <= init_q ? '0 : win_valid;
    dly_beat_q[0]  <= win_beat;
    dly_epoch_q[0] <= win_epoch;
    for (int c = 0; c < MAX_NSC; c++) begin
      dly_framed_q[0][c] <= a_win[c].tag.framed;
    end
    for (int k = 1; k < REF_DELAY; k++) begin
      dly_valid_q[k] <= init_q ? '0 : dly_valid_q[k-1];
      dly_beat_q[k]  <= dly_beat_q[k-1];
      dly_epoch_q[k] <= dly_epoch_q[k-1];
      dly_framed_q[k] <= dly_framed_q[k-1];
    end
  end

  always_comb begin
    for (int c = 0; c < MAX_NSC; c++) begin
      a_win[c]               = '0;
      a_win[c].valid         = win_valid[c];
      a_win[c].tag.beat_idx  = win_beat[c];
      a_win[c].tag.nco_epoch = win_epoch[c];
      a_win[c].tag.framed    = (MODE == 2) && (jumped_q[c] || !in_order[c]);
      a_win[c].win           = $bits(a_win[c].win)'(win_data[c][WIN_BITS-1:0]);
      a_ref[c]               = '0;
      a_ref[c].ref_rot       = $bits(a_ref[c].ref_rot)'(ref_data[c][REF_BITS-1:0]);
      if (MODE == 0) begin
        a_ref[c].valid         = ref_valid[c];
        a_ref[c].tag.beat_idx  = ref_beat[c];
        a_ref[c].tag.nco_epoch = ref_epoch[c];
      end else begin
        a_ref[c].valid         = dly_valid_q[REF_DELAY-1][c];
        a_ref[c].tag.beat_idx  = dly_beat_q[REF_DELAY-1][c];
        a_ref[c].tag.nco_epoch = dly_epoch_q[REF_DELAY-1][c];
        a_ref[c].tag.framed    = dly_framed_q[REF_DELAY-1][c];
      end
    end
    b_win                    = a_win;
    b_ref                    = a_ref;
    b_clear                  = clear;
    b_current                = win_current;
    b_change                 = tap_change;
    b_win[ISO].valid         = iso_win_valid;
    b_win[ISO].tag.beat_idx  = iso_win_beat;
    b_win[ISO].tag.nco_epoch = iso_win_epoch;
    b_ref[ISO].valid         = iso_ref_valid;
    b_ref[ISO].tag.beat_idx  = iso_ref_beat;
    b_ref[ISO].tag.nco_epoch = iso_ref_epoch;
    b_clear[ISO]             = iso_clear;
    b_current[ISO]           = iso_win_current;
    b_change[ISO]            = iso_tap_change;
  end

  // In-order windows, one beat after another on every lane, with at most one
  // jump per lane in mode 2 as a frame lock makes

  always_comb begin
    for (int c = 0; c < MAX_NSC; c++) begin
      in_order[c] = !win_valid[c] || !seen_q[c] || (win_beat[c] == last_q[c] + 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < MAX_NSC; c++) begin
      if (init_q) begin
        seen_q[c]   <= 1'b0;
        jumped_q[c] <= 1'b0;
      end else if (win_valid[c]) begin
        seen_q[c]   <= 1'b1;
        jumped_q[c] <= jumped_q[c] | !in_order[c];
        last_q[c]   <= win_beat[c];
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    assume (32'(read_bank) < NBANK);
    for (int c = 0; c < MAX_NSC; c++) begin
      if (MODE == 1 || (MODE == 2 && jumped_q[c])) begin
        assume (in_order[c]);
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Two copies
  // ---------------------------------------------------------------------------
  // The engine reads the served tag bank, the oldest, at the entry of the
  // slot cycle, which keeps every read ahead of the capture into its RAM bank
  logic                                           read_en;
  logic     [     BANK_W-1:0]                     a_serve_bank;
  logic     [     BANK_W-1:0]                     b_serve_bank;
  logic                                           a_read_active;
  logic                                           b_read_active;
  logic     [      CTX_W-1:0]                     a_read_ctx;
  logic     [      CTX_W-1:0]                     b_read_ctx;
  logic     [   CNT_W_SL-1:0]                     a_read_count;
  logic     [   CNT_W_SL-1:0]                     b_read_count;
  logic                                           a_read_paired;
  logic                                           b_read_paired;
  logic     [NCO_EPOCH_W-1:0]                     a_read_epoch;
  logic                                           a_read_current;
  logic     [NCO_EPOCH_W-1:0]                     b_read_epoch;
  logic                                           b_read_current;
  osd_smp_t [            1:0][1:0][CFG.ntaps-1:0] a_read_win;
  osd_smp_t [            1:0][1:0][CFG.ntaps-1:0] b_read_win;
  osd_sym_t [            1:0][1:0]                a_read_ref;
  osd_sym_t [            1:0][1:0]                b_read_ref;

  osd_upd_cap #(
      .CFG     (CFG),
      .win_t   (osd_win_t),
      .dd_ref_t(osd_dd_ref_t)
  ) u_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot_start (slot_start),
      .next_valid (next_valid),
      .next_ctx   (next_ctx),
      .win        (a_win),
      .win_current(win_current),
      .tap_change (tap_change),
      .dd_ref     (a_ref),
      .clear      (clear),
      .serve_bank (a_serve_bank),
      .read_en    (read_en),
      .read_bank  (read_bank),
      .read_idx   (read_idx),
      .read_active(a_read_active),
      .read_ctx   (a_read_ctx),
      .read_count (a_read_count),
      .read_paired(a_read_paired),
      .read_epoch (a_read_epoch),
      .read_current(a_read_current),
      .read_win   (a_read_win),
      .read_ref   (a_read_ref)
  );

  logic [BANK_W-1:0] served;

  assign served  = slot_start ? a_serve_bank
                 : ((32'(u_a.bank_ptr_q) == NBANK - 1) ? '0 : u_a.bank_ptr_q + 1'b1);
  assign read_en = (read_bank == served) && (read_idx == cyc_q);

  if (MODE == 0) begin : g_miter
    osd_upd_cap #(
        .CFG     (CFG),
        .win_t   (osd_win_t),
        .dd_ref_t(osd_dd_ref_t)
    ) u_b (
        .clk        (clk),
        .rst_n      (rst_n),
        .slot_start (slot_start),
        .next_valid (next_valid),
        .next_ctx   (next_ctx),
        .win        (b_win),
        .win_current(b_current),
        .tap_change (b_change),
        .dd_ref     (b_ref),
        .clear      (b_clear),
        .serve_bank (b_serve_bank),
        .read_en    (read_en),
        .read_bank  (read_bank),
        .read_idx   (read_idx),
        .read_active(b_read_active),
        .read_ctx   (b_read_ctx),
        .read_count (b_read_count),
        .read_paired(b_read_paired),
        .read_epoch (b_read_epoch),
        .read_current(b_read_current),
        .read_win   (b_read_win),
        .read_ref   (b_read_ref)
    );

    // -------------------------------------------------------------------------
    // Isolation of every context but ISO
    // -------------------------------------------------------------------------
    a_iso_ptr :
    assert property (@(posedge clk) init_q || (u_a.bank_ptr_q == u_b.bank_ptr_q &&
      u_a.cap_ctx_q == u_b.cap_ctx_q && u_a.bank_ctx_q == u_b.bank_ctx_q &&
      u_a.ram_ptr_q == u_b.ram_ptr_q && u_a.bank_ram_q == u_b.bank_ram_q &&
      a_serve_bank == b_serve_bank));

    // The RAM bank of the capture tag bank, shared with the served tag bank
    a_cap_ram :
    assert property (@(posedge clk) init_q ||
      u_a.bank_ram_q[u_a.bank_ptr_q] == u_a.ram_ptr_q);

    a_iso_cap_on :
    assert property (@(posedge clk) init_q || 32'(u_a.cap_ctx_q) == ISO ||
      u_a.cap_on_q == u_b.cap_on_q);

    a_iso_read :
    assert property (@(posedge clk) init_q || 32'(a_read_ctx) == ISO ||
      (a_read_active == b_read_active && a_read_count == b_read_count &&
       (32'(read_idx) >= 32'(a_read_count) || (a_read_paired == b_read_paired &&
        a_read_epoch == b_read_epoch && a_read_current == b_read_current &&
        (!a_read_paired || a_read_ref == b_read_ref)))));

    // Window of a valid entry, one cycle after its read
    logic read_check_q;

    always_ff @(posedge clk) begin
      read_check_q <= !init_q && read_en && 32'(a_read_ctx) != ISO &&
                      32'(read_idx) < 32'(a_read_count);
    end

    a_iso_read_win :
    assert property (@(posedge clk) init_q || !read_check_q || a_read_win == b_read_win);

    for (genvar b = 0; b < NBANK; b++) begin : g_bank
      logic [RAM_BANK_W-1:0] ram_bank;
      logic                      shared;

      assign ram_bank = u_a.bank_ram_q[b];
      assign shared   = (32'(u_a.bank_ptr_q) != b) &&
                        (ram_bank == u_a.bank_ram_q[u_a.bank_ptr_q]);

      a_iso_bank :
      assert property (@(posedge clk) init_q || 32'(u_a.bank_ctx_q[b]) == ISO ||
        (u_a.bank_active_q[b] == u_b.bank_active_q[b] &&
         u_a.bank_count_q[b] == u_b.bank_count_q[b]));

      for (genvar i = 0; i < BUF_N; i++) begin : g_entry
        // An entry is in the RAM or in the write register, and the capture
        // of either copy overwrites the entries of the served tag bank that
        // it has passed
        logic [RAM_ADDR_W-1:0] addr;
        logic [     WIN_W-1:0]     a_word;
        logic [     WIN_W-1:0]     b_word;
        logic                      passed;

        assign addr   = {ram_bank, IDX_W'(i)};
        assign a_word = (u_a.ram_we_q && u_a.ram_wr_addr_q == addr) ? u_a.ram_wr_data_q
                                                                     : u_a.u_ram.g_model.mem_q[addr];
        assign b_word = (u_b.ram_we_q && u_b.ram_wr_addr_q == addr) ? u_b.ram_wr_data_q
                                                                     : u_b.u_ram.g_model.mem_q[addr];
        assign passed = shared && (i < 32'(u_a.bank_count_q[u_a.bank_ptr_q]) ||
                                   i < 32'(u_b.bank_count_q[u_a.bank_ptr_q]));

        a_iso_entry :
        assert property (@(posedge clk) init_q || 32'(u_a.bank_ctx_q[b]) == ISO ||
          i >= 32'(u_a.bank_count_q[b]) ||
          ((passed || a_word == b_word) &&
          u_a.buf_q[b][i].beat == u_b.buf_q[b][i].beat &&
          u_a.buf_q[b][i].epoch == u_b.buf_q[b][i].epoch &&
          u_a.buf_q[b][i].framed == u_b.buf_q[b][i].framed &&
          u_a.buf_q[b][i].paired == u_b.buf_q[b][i].paired &&
          u_a.current_q[b][i] == u_b.current_q[b][i] &&
          (!u_a.buf_q[b][i].paired || u_a.buf_q[b][i].rref == u_b.buf_q[b][i].rref)));
      end
    end

    // Capture bank follows the capture context, which makes the miter inductive
    a_cap_bank_ctx :
    assert property (@(posedge clk) init_q ||
      (u_a.bank_ctx_q[u_a.bank_ptr_q] == u_a.cap_ctx_q && 32'(u_a.bank_ptr_q) < NBANK));

  end else begin : g_pair
    // -------------------------------------------------------------------------
    // Pairing, captured context of every entry
    // -------------------------------------------------------------------------
    logic [NBANK-1:0][BUF_N-1:0][CTX_W-1:0] src_q;

    always_ff @(posedge clk) begin
      for (int b = 0; b < NBANK; b++) begin
        for (int i = 0; i < BUF_N; i++) begin
          if (u_a.cap_we && 32'(u_a.cap_bank) == b && 32'(u_a.cap_count) == i) begin
            src_q[b][i] <= u_a.cap_ctx;
          end
        end
      end
    end

    for (genvar b = 0; b < NBANK; b++) begin : g_bank
      // never across contexts
      a_pair_ctx :
      assert property (@(posedge clk) init_q || !u_a.pair_we[b] ||
        src_q[b][u_a.pair_idx[b]] == u_a.bank_ctx_q[b]);

      // a window takes one reference
      a_pair_once :
      assert property (@(posedge clk) init_q || !u_a.pair_we[b] ||
        !u_a.buf_q[b][u_a.pair_idx[b]].paired);

      // a reference goes to one window
      for (genvar o = b + 1; o < NBANK; o++) begin : g_other
        a_pair_one_window :
        assert property (@(posedge clk) init_q ||
          !(u_a.pair_we[b] && u_a.pair_we[o] && u_a.bank_ctx_q[b] == u_a.bank_ctx_q[o]));
      end

      // entries in beat order
      for (genvar i = 1; i < BUF_N; i++) begin : g_entry
        a_pair_order :
        assert property (@(posedge clk) init_q || MODE != 1 || i >= 32'(u_a.bank_count_q[b]) ||
          u_a.buf_q[b][i].beat == u_a.buf_q[b][0].beat + BEAT_IDX_W'(i));
      end
    end
  end

endmodule
