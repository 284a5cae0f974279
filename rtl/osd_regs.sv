// =============================================================================
// osd_regs.sv : APB4 registers, shadow sets and interrupts
// =============================================================================

module osd_regs
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    // Protection is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // Control sets
    output osd_glb_cfg_t               glb_cfg,
    output osd_ctx_cfg_t [CFG.nsc-1:0] ctx_cfg,
    output logic         [CFG.nsc-1:0] cfg_epoch,
    output logic         [CFG.nsc-1:0] reset_req,
    input  logic                       table_take,

    // Status, only the events and counts that raise interrupts are read
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_lane_evt_t [CFG.nsc-1:0] evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input osd_ctx_sts_t  [CFG.nsc-1:0] sts,

    output logic irq
);

  // ---------------------------------------------------------------------------
  // Sizes and constants
  // ---------------------------------------------------------------------------
  localparam int unsigned NSC = CFG.nsc;
  localparam int unsigned DATA_W = APB_DATA_W;
  localparam int unsigned SH_N = 15;
  localparam int unsigned GLB_N = 14;
  localparam int unsigned INT_N = 6;

  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4F53_4401;

  // At P = 8 a context gets a quarter of the engine updates per symbol of
  // P = 2, so CMA takes a step twice as large and settles after a quarter of
  // the updates, and SYNC makes twice the DD updates to finish the taps
  // before TRACK. A 16QAM CMA update gains with the tap count, so above 15
  // taps it keeps the smaller step.
  localparam bit WIDE_BEAT = (CFG.p == 8);
  localparam bit SHORT_SPAN = (CFG.ntaps <= 15);

  // Engine steps and loop gains, exponents of 2^-k
  localparam logic [4:0] STEP_CMA_RESET = WIDE_BEAT ? 5'd5 : 5'd6;
  localparam logic [4:0] STEP_RDE_RESET = 5'd6;
  localparam logic [4:0] STEP_DD_RESET = 5'd7;
  localparam logic [4:0] TR_KP_RESET = 5'd12;
  localparam logic [4:0] TR_KI_RESET = 5'd17;
  localparam logic [4:0] TR_KP_ACQ_RESET = 5'd11;
  localparam logic [4:0] TR_KI_ACQ_RESET = 5'd16;
  localparam logic [4:0] CENT_KP_RESET = 5'd4;
  localparam logic [4:0] CENT_KI_RESET = 5'd9;
  localparam logic [4:0] TRK_STEP_RESET = 5'd8;
  localparam logic [4:0] FT_GAIN_RESET = 5'd10;

  // 16QAM steps: the tracker one step smaller than QPSK
  localparam logic [4:0] STEP_CMA_16QAM_RESET = (WIDE_BEAT && SHORT_SPAN) ? 5'd4 : 5'd5;
  localparam logic [4:0] STEP_DD_16QAM_RESET = 5'd7;
  localparam logic [4:0] TRK_STEP_16QAM_RESET = 5'd9;

  // Other context controls
  localparam logic [5:0] CPR_WINDOW_RESET = 6'd32;
  localparam logic [3:0] SLIP_PILOTS_RESET = 4'd3;
  localparam logic [3:0] MISS_LIMIT_RESET = 4'd4;
  localparam logic [7:0] LLR_SCALE_QPSK_RESET = 8'd32;
  localparam logic [7:0] LLR_SCALE_16QAM_RESET = 8'd128;
  localparam logic [7:0] HDR_THRESH_RESET = 8'd96;
  localparam logic [15:0] SNR_THRESH_RESET = 16'h0A00;
  localparam logic [15:0] CMA_THRESH_RESET = 16'h3600;
  localparam logic [11:0] CMA_UPDATES_RESET = WIDE_BEAT ? 12'd200 : 12'd800;
  localparam logic [11:0] RDE_UPDATES_RESET = 12'd200;
  localparam logic [11:0] DD_UPDATES_RESET = WIDE_BEAT ? 12'd400 : 12'd200;
  localparam logic [6:0] SYNC_THRESH_RESET = 7'd48;
  localparam logic [5:0] TED_WINDOW_RESET = 6'd32;
  localparam logic [4:0] TED_DET_SHIFT_RESET = 5'd12;

  // Input rotator, off at a step of 0
  localparam logic [4:0] ROT_STEP_RESET = 5'd0;
  localparam logic [4:0] ROT_LEAK_RESET = 5'd12;

  // Global controls
  localparam logic [4:0] CAP_RESET = 5'd8;
  localparam logic [7:0] BACKOFF_BASE_RESET = 8'd4;
  localparam logic [3:0] BACKOFF_LIMIT_RESET = 4'd6;
  localparam logic [15:0] ACQ_WINDOW_RESET = acq_window_reset(CFG.slot_cycles, CFG.p);
  localparam logic [15:0] WATCHDOG_RESET = 16'd4096;
  localparam logic [15:0] FOE_LIMIT_RESET = 16'd2048;
  localparam logic [15:0] FOE_THRESH_RESET = 16'h0800;
  localparam logic [15:0] SING_THRESH_RESET = 16'h1999;

  // ---------------------------------------------------------------------------
  // Register words
  // ---------------------------------------------------------------------------
  // Context words by offset / 4
  localparam int unsigned CTX_CTRL = 0;
  localparam int unsigned CTX_APPLY = 1;
  localparam int unsigned CTX_STEPS = 2;
  localparam int unsigned CTX_TR_GAINS = 3;
  localparam int unsigned CTX_LOOP_GAINS = 4;
  localparam int unsigned CTX_CPR = 5;
  localparam int unsigned CTX_LLR = 6;
  localparam int unsigned CTX_SNR_THRESH = 7;
  localparam int unsigned CTX_CMA_THRESH = 8;
  localparam int unsigned CTX_CMA_UPDATES = 9;
  localparam int unsigned CTX_SYNC_UPDATES = 10;
  localparam int unsigned CTX_SYNC_THRESH = 11;
  localparam int unsigned CTX_TED = 12;
  localparam int unsigned CTX_STEPS_16QAM = 13;
  localparam int unsigned CTX_ROT = 14;
  localparam int unsigned CTX_STATE = 16;
  localparam int unsigned CTX_NCO_WORD = 17;
  localparam int unsigned CTX_FOE_WORD = 18;
  localparam int unsigned CTX_SNR = 19;
  localparam int unsigned CTX_SLIP_COUNT = 20;
  localparam int unsigned CTX_LOCK_COUNT = 21;
  localparam int unsigned CTX_ATTEMPTS = 22;
  localparam int unsigned CTX_INT_STATUS = 24;
  localparam int unsigned CTX_INT_ENABLE = 25;

  // Global words by offset / 4
  localparam int unsigned GLB_ID = 0;
  localparam int unsigned GLB_BUILD0 = 1;
  localparam int unsigned GLB_BUILD1 = 2;
  localparam int unsigned GLB_TABLE_APPLY = 3;
  localparam int unsigned GLB_SLOT_TABLE0 = 4;
  localparam int unsigned GLB_SLOT_TABLE1 = 5;
  localparam int unsigned GLB_CAPS = 6;
  localparam int unsigned GLB_BACKOFF = 8;
  localparam int unsigned GLB_ACQ_WINDOW = 9;
  localparam int unsigned GLB_WATCHDOG = 10;
  localparam int unsigned GLB_FOE_LIMIT = 11;
  localparam int unsigned GLB_FOE_THRESH = 12;
  localparam int unsigned GLB_SING_THRESH = 13;
  localparam int unsigned GLB_IRQ_STATUS = 16;

  localparam logic [SH_N-1:0][DATA_W-1:0] SH_MASK = '{
      CTX_ROT: 32'h0000_1F1F,
      CTX_TED: 32'h0000_1F3F,
      CTX_STEPS_16QAM: 32'h1F1F_001F,
      CTX_SYNC_THRESH: 32'h0000_007F,
      CTX_SYNC_UPDATES: 32'h0FFF_0FFF,
      CTX_CMA_UPDATES: 32'h0000_0FFF,
      CTX_CMA_THRESH: 32'h0000_FFFF,
      CTX_SNR_THRESH: 32'h0000_FFFF,
      CTX_LLR: 32'h00FF_FFFF,
      CTX_CPR: 32'h000F_0F3F,
      CTX_LOOP_GAINS: 32'h1F1F_1F1F,
      CTX_TR_GAINS: 32'h1F1F_1F1F,
      CTX_STEPS: 32'h001F_1F1F,
      CTX_APPLY: 32'h0000_0000,
      CTX_CTRL: 32'h0000_0007,
      default: 32'h0000_0000
  };

  localparam logic [SH_N-1:0][DATA_W-1:0] SH_RESET = '{
      CTX_ROT: {19'h0, ROT_LEAK_RESET, 3'h0, ROT_STEP_RESET},
      CTX_TED: {19'h0, TED_DET_SHIFT_RESET, 2'h0, TED_WINDOW_RESET},
      CTX_STEPS_16QAM: {
        3'h0, TRK_STEP_16QAM_RESET, 3'h0, STEP_DD_16QAM_RESET, 11'h0, STEP_CMA_16QAM_RESET
      },
      CTX_SYNC_THRESH: {25'h0, SYNC_THRESH_RESET},
      CTX_SYNC_UPDATES: {4'h0, DD_UPDATES_RESET, 4'h0, RDE_UPDATES_RESET},
      CTX_CMA_UPDATES: {20'h0, CMA_UPDATES_RESET},
      CTX_CMA_THRESH: {16'h0, CMA_THRESH_RESET},
      CTX_SNR_THRESH: {16'h0, SNR_THRESH_RESET},
      CTX_LLR: {8'h0, LLR_SCALE_16QAM_RESET, HDR_THRESH_RESET, LLR_SCALE_QPSK_RESET},
      CTX_CPR: {12'h0, MISS_LIMIT_RESET, 4'h0, SLIP_PILOTS_RESET, 2'h0, CPR_WINDOW_RESET},
      CTX_LOOP_GAINS: {
        3'h0, CENT_KI_RESET, 3'h0, FT_GAIN_RESET, 3'h0, TRK_STEP_RESET, 3'h0, CENT_KP_RESET
      },
      CTX_TR_GAINS: {
        3'h0, TR_KI_ACQ_RESET, 3'h0, TR_KP_ACQ_RESET, 3'h0, TR_KI_RESET, 3'h0, TR_KP_RESET
      },
      CTX_STEPS: {11'h0, STEP_DD_RESET, 3'h0, STEP_RDE_RESET, 3'h0, STEP_CMA_RESET},
      CTX_APPLY: 32'h0000_0000,
      CTX_CTRL: 32'h0000_0000,
      default: 32'h0000_0000
  };

  localparam logic [GLB_N-1:0][DATA_W-1:0] GLB_MASK = '{
      GLB_SING_THRESH: 32'h0000_FFFF,
      GLB_FOE_THRESH: 32'h0000_FFFF,
      GLB_FOE_LIMIT: 32'h0000_FFFF,
      GLB_WATCHDOG: 32'h0000_FFFF,
      GLB_ACQ_WINDOW: 32'h0000_FFFF,
      GLB_BACKOFF: 32'h0000_0FFF,
      GLB_CAPS: 32'h1F1F_1F1F,
      GLB_SLOT_TABLE1: 32'hBBBB_BBBB,
      GLB_SLOT_TABLE0: 32'hBBBB_BBBB,
      default: 32'h0000_0000
  };

  localparam logic [GLB_N-1:0][DATA_W-1:0] GLB_RESET = '{
      GLB_SING_THRESH: {16'h0, SING_THRESH_RESET},
      GLB_FOE_THRESH: {16'h0, FOE_THRESH_RESET},
      GLB_FOE_LIMIT: {16'h0, FOE_LIMIT_RESET},
      GLB_WATCHDOG: {16'h0, WATCHDOG_RESET},
      GLB_ACQ_WINDOW: {16'h0, ACQ_WINDOW_RESET},
      GLB_BACKOFF: {20'h0, BACKOFF_LIMIT_RESET, BACKOFF_BASE_RESET},
      GLB_CAPS: {4{3'h0, CAP_RESET}},
      GLB_SLOT_TABLE1: default_slot_word(),
      GLB_SLOT_TABLE0: default_slot_word(),
      default: 32'h0000_0000
  };

  // Slots s and s + 8 reserved for context s < NSC
  function automatic logic [DATA_W-1:0] default_slot_word();
    logic [DATA_W-1:0] word;
    word = '0;
    for (int s = 0; s < 8; s++) begin
      if (s < NSC) begin
        word[4*s+:4] = {1'b1, 1'b0, 2'(s)};
      end
    end
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset release
  // ---------------------------------------------------------------------------
  // rst_n has a synchronizer of its own here, away from the reset net of the
  // rest of the block. Its last stage is doubled so that PREADY and the access
  // gate sit on a flop with few loads.
  logic rst_logic_n;
  logic rst_port_n;

  osd_rst_sync #(
      .COPIES(2)
  ) u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n({rst_port_n, rst_logic_n})
  );

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  logic                          access;
  logic                          write;
  logic [DATA_W-1:0]             byte_mask;
  logic [       3:0]             page;
  logic [       5:0]             word;
  logic                          glb_page;
  logic [   NSC-1:0]             ctx_page;

  logic [DATA_W-1:0]             rd_data;
  logic                          mapped;
  logic                          read_only;
  logic                          refused;
  logic                          write_ok;

  logic [ GLB_N-1:0][DATA_W-1:0] glb_word;
  logic                          table_apply_q;
  logic [       2:0][DATA_W-1:0] table_active;

  logic [  SH_N-1:0][DATA_W-1:0] ctx_shadow    [NSC];
  logic [  SH_N-1:0][DATA_W-1:0] ctx_active    [NSC];
  logic [   NSC-1:0]             apply_q;
  logic [   NSC-1:0]             epoch_q;
  logic [   NSC-1:0]             reset_req_q;
  logic [   NSC-1:0]             copy;
  logic [ INT_N-1:0]             int_status    [NSC];
  logic [ INT_N-1:0]             int_enable    [NSC];
  logic [   NSC-1:0]             int_pending;
  logic                          irq_q;

  assign pready   = rst_port_n;
  assign access   = psel & penable & rst_port_n;
  assign write    = access & pwrite;
  assign page     = paddr[11:8];
  assign word     = paddr[7:2];
  assign glb_page = (page == 4'd0);

  always_comb begin
    for (int b = 0; b < DATA_W / 8; b++) begin
      byte_mask[8*b+:8] = {8{pstrb[b]}};
    end
    for (int c = 0; c < NSC; c++) begin
      ctx_page[c] = (page == 4'(c + 1));
    end
  end

  // Read data, map and refusals
  always_comb begin
    rd_data   = '0;
    mapped    = 1'b0;
    read_only = 1'b0;
    refused   = 1'b0;

    if (glb_page) begin
      mapped = 1'b1;
      case (int'(word))
        GLB_ID: begin
          rd_data   = ID_VALUE;
          read_only = 1'b1;
        end
        GLB_BUILD0: begin
          rd_data   = {11'h0, 5'(CFG.ntaps), 4'h0, 4'(CFG.p), 5'h0, 3'(CFG.nsc)};
          read_only = 1'b1;
        end
        GLB_BUILD1: begin
          rd_data   = {20'h0, 4'(CFG.lead), 3'h0, 5'(CFG.slot_cycles)};
          read_only = 1'b1;
        end
        GLB_TABLE_APPLY: rd_data = {31'h0, table_apply_q};
        GLB_SLOT_TABLE0, GLB_SLOT_TABLE1, GLB_CAPS: begin
          rd_data = glb_word[word[3:0]];
          refused = table_apply_q;
        end
        GLB_BACKOFF, GLB_ACQ_WINDOW, GLB_WATCHDOG, GLB_FOE_LIMIT, GLB_FOE_THRESH,
        GLB_SING_THRESH: begin
          rd_data = glb_word[word[3:0]];
        end
        GLB_IRQ_STATUS: begin
          rd_data   = DATA_W'(int_pending);
          read_only = 1'b1;
        end
        default: mapped = 1'b0;
      endcase
    end

    for (int c = 0; c < NSC; c++) begin
      if (ctx_page[c]) begin
        mapped = 1'b1;
        case (int'(word))
          CTX_APPLY: rd_data = {31'h0, apply_q[c]};
          CTX_CTRL, CTX_STEPS, CTX_TR_GAINS, CTX_LOOP_GAINS, CTX_CPR, CTX_LLR, CTX_SNR_THRESH,
          CTX_CMA_THRESH, CTX_CMA_UPDATES, CTX_SYNC_UPDATES, CTX_SYNC_THRESH, CTX_TED,
          CTX_STEPS_16QAM, CTX_ROT: begin
            rd_data = ctx_shadow[c][word[3:0]];
            refused = apply_q[c];
          end
          CTX_STATE: begin
            rd_data   = {27'h0, sts[c].framed, 1'b0, sts[c].state};
            read_only = 1'b1;
          end
          CTX_NCO_WORD: begin
            rd_data   = sts[c].nco_word;
            read_only = 1'b1;
          end
          CTX_FOE_WORD: begin
            rd_data   = sts[c].foe_word;
            read_only = 1'b1;
          end
          CTX_SNR: begin
            rd_data   = {16'h0, sts[c].snr};
            read_only = 1'b1;
          end
          CTX_SLIP_COUNT: begin
            rd_data   = {16'h0, sts[c].slip_count};
            read_only = 1'b1;
          end
          CTX_LOCK_COUNT: begin
            rd_data   = {sts[c].cnt.lol_count, sts[c].cnt.lock_count};
            read_only = 1'b1;
          end
          CTX_ATTEMPTS: begin
            rd_data   = {sts[c].cnt.failures, sts[c].cnt.attempts};
            read_only = 1'b1;
          end
          CTX_INT_STATUS: rd_data = DATA_W'(int_status[c]);
          CTX_INT_ENABLE: rd_data = DATA_W'(int_enable[c]);
          default: mapped = 1'b0;
        endcase
      end
    end
  end

  assign write_ok = write & mapped & ~read_only & ~refused;
  assign prdata   = (access & ~pwrite & mapped) ? rd_data : '0;
  assign pslverr  = access & (~mapped | (pwrite & (read_only | refused)));

  // ---------------------------------------------------------------------------
  // Global registers and the slot table
  // ---------------------------------------------------------------------------
  logic table_copy;

  assign table_copy = table_take & table_apply_q;

  always_ff @(posedge clk or negedge rst_logic_n) begin
    if (!rst_logic_n) begin
      glb_word      <= GLB_RESET;
      table_apply_q <= 1'b0;
      table_active  <= GLB_RESET[GLB_CAPS:GLB_SLOT_TABLE0];
    end else begin
      if (write_ok && glb_page) begin
        for (int n = 0; n < GLB_N; n++) begin
          if (int'(word) == n) begin
            glb_word[n] <= (glb_word[n] & ~(GLB_MASK[n] & byte_mask))
                         | (pwdata & GLB_MASK[n] & byte_mask);
          end
        end
      end

      if (table_copy) begin
        table_apply_q <= 1'b0;
        table_active  <= glb_word[GLB_CAPS:GLB_SLOT_TABLE0];
      end else if (write_ok && glb_page && int'(word) == GLB_TABLE_APPLY && pstrb[0]
                   && pwdata[0]) begin
        table_apply_q <= 1'b1;
      end
    end
  end

  always_comb begin
    glb_cfg = '0;
    for (int s = 0; s < ROUND_SLOTS; s++) begin
      glb_cfg.slot_table[s].reserved = table_active[s/8][4*(s%8)+3];
      glb_cfg.slot_table[s].ctx      = table_active[s/8][4*(s%8)+:CTX_W];
    end
    for (int c = 0; c < MAX_NSC; c++) begin
      glb_cfg.cap[c] = table_active[2][8*c+:CAP_W];
    end
    glb_cfg.backoff_base   = glb_word[GLB_BACKOFF][7:0];
    glb_cfg.backoff_limit  = glb_word[GLB_BACKOFF][11:8];
    glb_cfg.acq_window     = glb_word[GLB_ACQ_WINDOW][15:0];
    glb_cfg.watchdog_limit = glb_word[GLB_WATCHDOG][15:0];
    glb_cfg.foe_limit      = glb_word[GLB_FOE_LIMIT][15:0];
    glb_cfg.foe_thresh     = glb_word[GLB_FOE_THRESH][15:0];
    glb_cfg.sing_thresh    = glb_word[GLB_SING_THRESH][15:0];
  end

  // ---------------------------------------------------------------------------
  // Context shadow and active sets
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NSC; c++) begin : g_ctx
    logic sh_write;
    logic apply_set;

    assign sh_write = write_ok & ctx_page[c];
    assign apply_set = sh_write & (int'(word) == CTX_APPLY) & pstrb[0] & pwdata[0];
    assign copy[c]   = apply_q[c]
                     & (evt[c].sf_boundary | (sts[c].state == LOCK_OFF) | evt[c].wd_expired);

    always_ff @(posedge clk or negedge rst_logic_n) begin
      if (!rst_logic_n) begin
        ctx_shadow[c]  <= SH_RESET;
        ctx_active[c]  <= SH_RESET;
        apply_q[c]     <= 1'b0;
        epoch_q[c]     <= 1'b0;
        reset_req_q[c] <= 1'b0;
      end else begin
        reset_req_q[c] <= 1'b0;

        if (sh_write) begin
          for (int n = 0; n < SH_N; n++) begin
            if (int'(word) == n) begin
              ctx_shadow[c][n] <= (ctx_shadow[c][n] & ~(SH_MASK[n] & byte_mask))
                                | (pwdata & SH_MASK[n] & byte_mask);
            end
          end
        end

        if (copy[c]) begin
          ctx_active[c]              <= ctx_shadow[c];
          ctx_active[c][CTX_CTRL][2] <= 1'b0;
          ctx_shadow[c][CTX_CTRL][2] <= 1'b0;
          apply_q[c]                 <= 1'b0;
          epoch_q[c]                 <= ~epoch_q[c];
          reset_req_q[c]             <= ctx_shadow[c][CTX_CTRL][2];
        end else if (apply_set) begin
          apply_q[c] <= 1'b1;
        end
      end
    end

    always_comb begin
      ctx_cfg[c]               = '0;
      ctx_cfg[c].enable        = ctx_active[c][CTX_CTRL][0];
      ctx_cfg[c].mod16         = ctx_active[c][CTX_CTRL][1];
      ctx_cfg[c].step_cma      = ctx_active[c][CTX_STEPS][4:0];
      ctx_cfg[c].step_rde      = ctx_active[c][CTX_STEPS][12:8];
      ctx_cfg[c].step_dd       = ctx_active[c][CTX_STEPS][20:16];
      ctx_cfg[c].tr_kp         = ctx_active[c][CTX_TR_GAINS][4:0];
      ctx_cfg[c].tr_ki         = ctx_active[c][CTX_TR_GAINS][12:8];
      ctx_cfg[c].tr_kp_acq     = ctx_active[c][CTX_TR_GAINS][20:16];
      ctx_cfg[c].tr_ki_acq     = ctx_active[c][CTX_TR_GAINS][28:24];
      ctx_cfg[c].cent_kp       = ctx_active[c][CTX_LOOP_GAINS][4:0];
      ctx_cfg[c].cent_ki       = ctx_active[c][CTX_LOOP_GAINS][28:24];
      ctx_cfg[c].trk_step      = ctx_active[c][CTX_LOOP_GAINS][12:8];
      ctx_cfg[c].ft_gain       = ctx_active[c][CTX_LOOP_GAINS][20:16];
      ctx_cfg[c].cpr_window    = ctx_active[c][CTX_CPR][5:0];
      ctx_cfg[c].slip_pilots   = ctx_active[c][CTX_CPR][11:8];
      ctx_cfg[c].miss_limit    = ctx_active[c][CTX_CPR][19:16];
      ctx_cfg[c].hdr_thresh    = ctx_active[c][CTX_LLR][15:8];
      ctx_cfg[c].snr_thresh    = ctx_active[c][CTX_SNR_THRESH][15:0];
      ctx_cfg[c].cma_thresh    = ctx_active[c][CTX_CMA_THRESH][15:0];
      ctx_cfg[c].cma_updates   = ctx_active[c][CTX_CMA_UPDATES][11:0];
      ctx_cfg[c].rde_updates   = ctx_active[c][CTX_SYNC_UPDATES][11:0];
      ctx_cfg[c].dd_updates    = ctx_active[c][CTX_SYNC_UPDATES][27:16];
      ctx_cfg[c].sync_thresh   = ctx_active[c][CTX_SYNC_THRESH][6:0];
      ctx_cfg[c].ted_window    = ctx_active[c][CTX_TED][5:0];
      ctx_cfg[c].ted_det_shift = ctx_active[c][CTX_TED][12:8];
      ctx_cfg[c].rot_step      = ctx_active[c][CTX_ROT][4:0];
      ctx_cfg[c].rot_leak      = ctx_active[c][CTX_ROT][12:8];

      // Steps of 16QAM contexts
      begin
        ctx_cfg[c].step_cma_16qam = ctx_active[c][CTX_STEPS_16QAM][4:0];
        ctx_cfg[c].step_dd_16qam  = ctx_active[c][CTX_STEPS_16QAM][20:16];
        ctx_cfg[c].trk_step_16qam = ctx_active[c][CTX_STEPS_16QAM][28:24];
      end

      // LLR scales per modulation
      begin
        ctx_cfg[c].llr_scale_qpsk  = ctx_active[c][CTX_LLR][7:0];
        ctx_cfg[c].llr_scale_16qam = ctx_active[c][CTX_LLR][23:16];
      end
    end

    // -------------------------------------------------------------------------
    // Interrupt causes
    // -------------------------------------------------------------------------
    osd_lock_e             prev_state;
    logic                  prev_buf_error;
    logic                  prev_wd_expired;
    logic      [INT_N-1:0] cause;
    logic      [INT_N-1:0] w1c;

    assign cause[0] = (sts[c].state == LOCK_TRACK) & (prev_state != LOCK_TRACK);
    assign cause[1] = sts[c].lol;
    assign cause[2] = (sts[c].state == LOCK_BACKOFF) & (prev_state != LOCK_BACKOFF);
    assign cause[3] = evt[c].buf_error & ~prev_buf_error;
    assign cause[4] = evt[c].wd_expired & ~prev_wd_expired;
    assign cause[5] = evt[c].slip;

    assign w1c = (write_ok & ctx_page[c] & (int'(word) == CTX_INT_STATUS))
               ? (pwdata[INT_N-1:0] & byte_mask[INT_N-1:0]) : '0;

    always_ff @(posedge clk or negedge rst_logic_n) begin
      if (!rst_logic_n) begin
        prev_state      <= LOCK_OFF;
        prev_buf_error  <= 1'b0;
        prev_wd_expired <= 1'b0;
        int_status[c]   <= '0;
        int_enable[c]   <= '0;
      end else begin
        prev_state      <= sts[c].state;
        prev_buf_error  <= evt[c].buf_error;
        prev_wd_expired <= evt[c].wd_expired;
        int_status[c]   <= (int_status[c] & ~w1c) | cause;
        if (write_ok && ctx_page[c] && int'(word) == CTX_INT_ENABLE) begin
          int_enable[c] <= (int_enable[c] & ~byte_mask[INT_N-1:0])
                         | (pwdata[INT_N-1:0] & byte_mask[INT_N-1:0]);
        end
      end
    end

    assign int_pending[c] = |(int_status[c] & int_enable[c]);
  end

  assign cfg_epoch = epoch_q;
  assign reset_req = reset_req_q;

  always_ff @(posedge clk or negedge rst_logic_n) begin
    if (!rst_logic_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |int_pending;
    end
  end

  assign irq = irq_q;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_pready_in_reset :
  assert property (@(negedge clk) !rst_n |-> !pready);

  a_no_access_in_reset :
  assert property (@(negedge clk) !rst_logic_n |-> !pready && !access);

  // Out of reset every access phase completes, so the next access needs a
  // fresh setup phase
  logic access_done_q;

  always_ff @(posedge clk or negedge rst_logic_n) begin
    if (!rst_logic_n) begin
      access_done_q <= 1'b0;
    end else begin
      access_done_q <= psel & penable;
    end
  end

  a_apb_setup_first :
  assert property (@(posedge clk) disable iff (!rst_logic_n) psel && penable |-> $past(
      psel
  ) && !access_done_q);

  // Write data and strobes are defined in write transfers only
  a_apb_access_stable :
  assert property (@(posedge clk) disable iff (!rst_logic_n) psel && penable |-> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || ($stable(
      pwdata
  ) && $stable(
      pstrb
  ))));

  a_table_apply_clears_at_copy :
  assert property (@(posedge clk) disable iff (!rst_logic_n) $fell(
      table_apply_q
  ) |-> $past(
      table_copy
  ));

  for (genvar c = 0; c < NSC; c++) begin : g_ctx_sva
    a_apply_clears_at_copy :
    assert property (@(posedge clk) disable iff (!rst_logic_n) $fell(
        apply_q[c]
    ) |-> $past(
        copy[c]
    ));

    a_reset_req_after_copy :
    assert property (@(posedge clk) disable iff (!rst_logic_n) reset_req_q[c] |-> $past(copy[c]));
  end
`endif

endmodule
