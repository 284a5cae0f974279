// =============================================================================
// osd_tb_pkg.sv : testbench classes for the osd top level
// =============================================================================

package osd_tb_pkg;

  timeunit 1ps; timeprecision 1ps;

  import osd_pkg::*;

  // ---------------------------------------------------------------------------
  // Transaction-level model, C++ through DPI-C
  // ---------------------------------------------------------------------------
  // Chained model of the whole block, stepped once a cycle by the scoreboard
  // from the input ports, the APB signals and the synchronized reset.
  import "DPI-C" function chandle osd_chain_new(
    input int nsc,
    input int p,
    input int ntaps,
    input int slot_cycles,
    input int lead
  );
  import "DPI-C" function void osd_chain_free(input chandle model);
  import "DPI-C" function void osd_chain_step(
    input chandle model,
    input int in_reset,
    input int in_valid,
    input bit [4*16*18-1:0] in_x,
    input bit [4*16*18-1:0] in_y,
    input int psel,
    input int penable,
    input int pwrite,
    input int paddr,
    input int pwdata,
    input int pstrb
  );
  import "DPI-C" function int osd_chain_llr(
    input chandle model,
    input int lane,
    output bit [383:0] tdata,
    output bit [10:0] tuser,
    output bit tlast
  );
  import "DPI-C" function int osd_chain_sts(
    input chandle model,
    input int lane,
    output bit [127:0] tdata
  );
  import "DPI-C" function int osd_chain_state(
    input chandle model,
    input int lane
  );

  // osd_demap model queues, filled by the probe bound to osd_demap
  import "DPI-C" function int osd_dm_attached(input int lane);
  import "DPI-C" function int osd_dm_pop_llr(
    input int lane,
    output bit [383:0] tdata,
    output bit [10:0] tuser,
    output bit tlast
  );
  import "DPI-C" function int osd_dm_pop_sts(
    input int lane,
    output bit [127:0] tdata
  );

  // rule hits counted by the probe models, -1 without the probe
  import "DPI-C" function longint osd_rule_hits(input int n);

  // ---------------------------------------------------------------------------
  // Failure log
  // ---------------------------------------------------------------------------
  class osd_log;
    static int unsigned errors;
    static int unsigned max_errors = 20;

    static function void fail(string msg);
      errors++;
      $display("ERROR %0t: %s", $time, msg);
      if (errors >= max_errors) $fatal(1, "too many errors");
    endfunction

    static function void note(string msg);
      $display("NOTE  %0t: %s", $time, msg);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Runtime copy of the build and the run options
  // ---------------------------------------------------------------------------
  class osd_tb_cfg;
    int          nsc;
    int          p;
    int          ntaps;
    int          slot_cycles;
    int          lead;
    int unsigned seed;
    string       test;
    string       stim           [4];
    bit          mod16          [4];
    string       case_name           = "";
    string       case_dir            = "dv/tests/cases";
    int          valid_permille;

    function new(int nsc, int p, int ntaps, int slot_cycles, int lead);
      this.nsc         = nsc;
      this.p           = p;
      this.ntaps       = ntaps;
      this.slot_cycles = slot_cycles;
      this.lead        = lead;
      seed             = 1;
      test             = "smoke";
      valid_permille   = 977;
      void'($value$plusargs("seed=%d", seed));
      void'($value$plusargs("test=%s", test));
      void'($value$plusargs("valid_permille=%d", valid_permille));
      void'($value$plusargs("case=%s", case_name));
      void'($value$plusargs("case_dir=%s", case_dir));
      for (int c = 0; c < 4; c++) begin
        string key;
        stim[c]  = "";
        mod16[c] = 1'b0;
        if (case_name != "" && c < nsc) begin
          stim[c] = $sformatf("%s/%s.sc%0d.stim", case_dir, case_name, c);
          read_meta($sformatf("%s/%s.sc%0d.meta", case_dir, case_name, c), c);
        end
        key = $sformatf("stim%0d=%%s", c);
        void'($value$plusargs(key, stim[c]));
      end
    endfunction

    // modulation of the case, the first of its "mods" line
    function void read_meta(string name, int c);
      int    fd = $fopen(name, "r");
      string line;
      if (fd == 0) $fatal(1, "cannot open %s", name);
      while ($fgets(
          line, fd
      ) != 0) begin
        if (line.len() > 5 && line.substr(0, 4) == "mods ")
          mod16[c] = line.len() >= 10 && line.substr(5, 9) == "16qam";
      end
      $fclose(fd);
    endfunction

    function int beats_per_sf();
      return SF_SYMBOLS / p;
    endfunction

    // ACQ_WINDOW after reset: the rounds that span 64 rounds of the default build
    function int acq_window_reset();
      return (8192 + slot_cycles * p - 1) / (slot_cycles * p);
    endfunction

    // CMA steps, settle count and SYNC counts after reset, which follow P
    function bit [31:0] steps_reset();
      return (p == 8) ? 32'h0007_0605 : 32'h0007_0606;
    endfunction

    function bit [31:0] steps_16qam_reset();
      return (p == 8 && ntaps <= 15) ? 32'h0907_0004 : 32'h0907_0005;
    endfunction

    function int cma_updates_reset();
      return (p == 8) ? 200 : 800;
    endfunction

    function bit [31:0] sync_updates_reset();
      return (p == 8) ? 32'h0190_00c8 : 32'h00c8_00c8;
    endfunction

    // symbol j of beat b is payload
    function bit is_payload(int beat, int j);
      int n = beat * p + j;
      return n >= HDR_SYMBOLS && (n % PILOT_SPACING) != 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Seeded generator, one per lane so lanes never share a sequence
  // ---------------------------------------------------------------------------
  class osd_rng;
    bit [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function int range(int lo, int hi);
      return lo + int'(next() % (hi - lo + 1));
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Register map, from the register specification
  // ---------------------------------------------------------------------------
  class osd_regmap;
    // global page
    static bit [11:0] ID           = 12'h000;
    static bit [11:0] BUILD0       = 12'h004;
    static bit [11:0] BUILD1       = 12'h008;
    static bit [11:0] TABLE_APPLY  = 12'h00c;
    static bit [11:0] SLOT_TABLE0  = 12'h010;
    static bit [11:0] SLOT_TABLE1  = 12'h014;
    static bit [11:0] CAPS         = 12'h018;
    static bit [11:0] BACKOFF      = 12'h020;
    static bit [11:0] ACQ_WINDOW   = 12'h024;
    static bit [11:0] WATCHDOG     = 12'h028;
    static bit [11:0] FOE_LIMIT    = 12'h02c;
    static bit [11:0] FOE_THRESH   = 12'h030;
    static bit [11:0] SING_THRESH  = 12'h034;
    static bit [11:0] IRQ_STATUS   = 12'h040;

    // context page offsets
    static bit [11:0] CTRL         = 12'h00;
    static bit [11:0] APPLY        = 12'h04;
    static bit [11:0] STEPS        = 12'h08;
    static bit [11:0] TR_GAINS     = 12'h0c;
    static bit [11:0] LOOP_GAINS   = 12'h10;
    static bit [11:0] CPR          = 12'h14;
    static bit [11:0] LLR          = 12'h18;
    static bit [11:0] SNR_THRESH   = 12'h1c;
    static bit [11:0] CMA_THRESH   = 12'h20;
    static bit [11:0] CMA_UPDATES  = 12'h24;
    static bit [11:0] SYNC_UPDATES = 12'h28;
    static bit [11:0] SYNC_THRESH  = 12'h2c;
    static bit [11:0] TED          = 12'h30;
    static bit [11:0] STEPS_16QAM  = 12'h34;
    static bit [11:0] ROT          = 12'h38;
    static bit [11:0] STATE        = 12'h40;
    static bit [11:0] NCO_WORD     = 12'h44;
    static bit [11:0] FOE_WORD     = 12'h48;
    static bit [11:0] SNR          = 12'h4c;
    static bit [11:0] SLIP_COUNT   = 12'h50;
    static bit [11:0] LOCK_COUNT   = 12'h54;
    static bit [11:0] ATTEMPTS     = 12'h58;
    static bit [11:0] INT_STATUS   = 12'h60;
    static bit [11:0] INT_ENABLE   = 12'h64;

    static bit [31:0] ID_VALUE     = 32'h4f53_4401;

    static function bit [11:0] ctx(int c, bit [11:0] offset);
      return 12'h100 * 12'(c + 1) + offset;
    endfunction

    // slot table reset value: slots s and s + 8 reserved for s < nsc
    static function bit [31:0] table_reset(int nsc);
      bit [31:0] v = 0;
      for (int s = 0; s < nsc; s++) v[4*s+:4] = 4'(8 + s);
      return v;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // APB4 master
  // ---------------------------------------------------------------------------
  class osd_apb_master;
    virtual osd_apb_if vif;
    int unsigned       max_wait   = 64;
    int unsigned       transfers;

    function new(virtual osd_apb_if vif);
      this.vif = vif;
    endfunction

    task idle();
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = '0;
      vif.pprot   = '0;
    endtask

    // One transfer. With at_edge set the caller already stands at a falling
    // edge, so the setup phase is sampled at the next rising edge.
    task access (input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                 output bit [31:0] rdata, output bit err, input bit at_edge = 1'b0,
                 output int unsigned waits);
      if (!at_edge) @(negedge vif.clk);
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = write;
      vif.paddr   = addr;
      vif.pwdata  = write ? wdata : 32'h0;
      vif.pstrb   = write ? 4'hf : 4'h0;
      vif.pprot   = 3'b000;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      waits = 0;
      forever begin
        #100;
        if (vif.pready) break;
        waits++;
        if (waits > max_wait)
          $fatal(1, "APB transfer to %h not ready after %0d cycles", addr, waits);
        @(negedge vif.clk);
      end
      rdata = vif.prdata;
      err   = vif.pslverr;
      @(negedge vif.clk);
      idle();
      transfers++;
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit expect_err = 1'b0);
      bit          [31:0] rdata;
      bit                 err;
      int unsigned        waits;
      access (1'b1, addr, data, rdata, err, 1'b0, waits);
      if (err != expect_err)
        osd_log::fail($sformatf(
                      "APB write %h = %h: PSLVERR %0d, expected %0d", addr, data, err, expect_err));
    endtask

    task read(bit [11:0] addr, output bit [31:0] data, input bit expect_err = 1'b0);
      bit          err;
      int unsigned waits;
      access (1'b0, addr, 32'h0, data, err, 1'b0, waits);
      if (err != expect_err)
        osd_log::fail($sformatf("APB read %h: PSLVERR %0d, expected %0d", addr, err, expect_err));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Channelizer driver
  // ---------------------------------------------------------------------------
  class osd_chan_driver;
    virtual osd_port_if vif;
    osd_tb_cfg cfg;
    osd_rng rng[4];
    int fd[4];
    bit from_file[4];
    bit file_done[4];
    bit mute[4];  // lane outage, no valid beats
    bit dense[4];  // a file lane skips its idle lines, beats back to back
    int pace[4];  // a file lane takes a line only in every pace-th cycle
    bit stop;
    longint unsigned beats[4];  // valid beats driven
    longint unsigned file_beats[4];  // valid lines taken from the file, driven or not
    longint unsigned lines[4];
    longint unsigned force_cycle;  // random lanes drive a valid beat here

    function new(virtual osd_port_if vif, osd_tb_cfg cfg);
      this.vif = vif;
      this.cfg = cfg;
      for (int c = 0; c < 4; c++) begin
        rng[c]       = new(64'(cfg.seed) * 4 + 64'(c) + 1);
        fd[c]        = 0;
        from_file[c] = 1'b0;
        force_cycle  = '1;
        file_done[c] = 1'b0;
        mute[c]      = 1'b0;
        dense[c]     = 1'b0;
        pace[c]      = 1;
        if (c < cfg.nsc && cfg.stim[c] != "") begin
          fd[c] = $fopen(cfg.stim[c], "r");
          if (fd[c] == 0) $fatal(1, "cannot open stimulus %s", cfg.stim[c]);
          from_file[c] = 1'b1;
        end
      end
      vif.in_valid = '0;
      vif.in_x     = '0;
      vif.in_y     = '0;
    endfunction

    // a lane switches to another stimulus file from its first line
    function void play(int c, string path);
      if (fd[c] != 0) $fclose(fd[c]);
      fd[c] = $fopen(path, "r");
      if (fd[c] == 0) $fatal(1, "cannot open stimulus %s", path);
      cfg.stim[c]  = path;
      from_file[c] = 1'b1;
      file_done[c] = 1'b0;
      lines[c]     = 0;
    endfunction

    static function int hex_digit(byte ch);
      if (ch >= "0" && ch <= "9") return ch - "0";
      if (ch >= "a" && ch <= "f") return ch - "a" + 10;
      if (ch >= "A" && ch <= "F") return ch - "A" + 10;
      return -1;
    endfunction

    // One line: valid flag, then 2P X and 2P Y words of 18 bits in hex
    function bit parse_line(int c, string line, output bit valid, output bit [15:0][17:0] x,
                            output bit [15:0][17:0] y);
      int        words = 0;
      bit [31:0] value = 0;
      bit        in_word = 0;
      int        needed = 1 + 4 * cfg.p;
      x = '0;
      y = '0;
      valid = 0;
      for (int i = 0; i <= line.len(); i++) begin
        byte ch = (i < line.len()) ? line.getc(i) : 8'h20;
        int  d = hex_digit(ch);
        if (d >= 0) begin
          value   = (value << 4) | 32'(d);
          in_word = 1;
        end else if (in_word) begin
          if (words == 0) valid = value[0];
          else if (words <= 2 * cfg.p) x[words-1] = value[17:0];
          else if (words <= 4 * cfg.p) y[words-1-2*cfg.p] = value[17:0];
          words++;
          value   = 0;
          in_word = 0;
        end
      end
      return words == needed;
    endfunction

    function void random_beat(int c, output bit valid, output bit [15:0][17:0] x,
                              output bit [15:0][17:0] y);
      x = '0;
      y = '0;
      valid = rng[c].range(0, 999) < cfg.valid_permille;
      for (int s = 0; s < 2 * cfg.p; s++) begin
        x[s] = {9'(rng[c].range(-100, 100)), 9'(rng[c].range(-100, 100))};
        y[s] = {9'(rng[c].range(-100, 100)), 9'(rng[c].range(-100, 100))};
      end
    endfunction

    // Lanes draw their beats whether or not they are muted, so a lane's
    // sequence does not depend on the behaviour asked of the others.
    function void next_beat(int c, output bit valid, output bit [15:0][17:0] x,
                            output bit [15:0][17:0] y);
      x = '0;
      y = '0;
      valid = 0;
      if (from_file[c] && pace[c] > 1 && vif.cycle % longint'(pace[c]) != 0) return;
      if (from_file[c]) begin
        string line;
        while (!file_done[c]) begin
          if ($fgets(line, fd[c]) == 0) begin
            file_done[c] = 1'b1;
            osd_log::note($sformatf("stimulus of lane %0d ended after %0d lines", c, lines[c]));
            break;
          end
          if (line.len() == 0 || line.getc(0) == "#" || line.getc(0) == "\n") continue;
          lines[c]++;
          if (!parse_line(c, line, valid, x, y))
            $fatal(
                1, "stimulus %s line %0d: expected %0d words", cfg.stim[c], lines[c], 1 + 4 * cfg.p
            );
          if (valid) file_beats[c]++;
          if (dense[c] && !valid) continue;
          break;
        end
      end else begin
        random_beat(c, valid, x, y);
      end
      if (!from_file[c] && vif.cycle == force_cycle) valid = 1;
      if (mute[c] || stop) valid = 0;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        for (int c = 0; c < cfg.nsc; c++) begin
          bit              valid;
          bit [15:0][17:0] x;
          bit [15:0][17:0] y;
          next_beat(c, valid, x, y);
          vif.in_valid[c] = valid;
          vif.in_x[c]     = x;
          vif.in_y[c]     = y;
          if (valid && !vif.in_reset) beats[c]++;
        end
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Stream beats
  // ---------------------------------------------------------------------------
  class osd_llr_beat;
    int                      lane;
    longint unsigned         cycle;
    bit              [383:0] tdata;
    bit              [ 10:0] tuser;
    bit                      tlast;

    function string image();
      return $sformatf("L %0d %h %0d %h", cycle, tuser, tlast, tdata);
    endfunction
  endclass

  class osd_sts_beat;
    int              lane;
    longint unsigned cycle;
    osd_status_t     rec;

    function string image();
      return $sformatf("S %0d %h", cycle, rec);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard: stream rules of the interface specification, model compare
  // ---------------------------------------------------------------------------
  class osd_scoreboard;
    osd_tb_cfg             cfg;
    virtual osd_apb_if     apb_vif;
    virtual osd_port_if    vif;
    chandle                chain;

    // per lane
    bit                    in_sf              [4];
    int                    beat_idx           [4];
    bit                    sf_mod16           [4];
    bit                    sf_cut             [4];
    bit                    sf_sent_last       [4];  // the last ended superframe was sent
    bit                    sf_sent_mod16      [4];
    longint unsigned       last_tlast_cycle   [4];
    longint unsigned       sof_cycle          [4];
    bit                    have_sts           [4];
    bit                    expect_first       [4];
    osd_status_t           prev_sts           [4];
    longint unsigned       llr_beats          [4];
    longint unsigned       llr_sfs            [4];
    longint unsigned       cut_sfs            [4];
    longint unsigned       sts_beats          [4];
    longint unsigned       model_llr_checked  [4];
    longint unsigned       model_sts_checked  [4];
    longint unsigned       model_llr_uncovered[4];
    longint unsigned       model_sts_uncovered[4];
    bit              [7:0] hdr_thresh         [4];
    bit                    hdr_thresh_known   [4];
    int                    first_track_cycle  [4];
    bit                    sent_watch         [4];  // whole superframes end in TRACK
    int                    sent_matches       [4];
    longint unsigned       sent_whole         [4];
    bit                    sent_short_known   [4];  // a short header count is on the known list
    longint unsigned       sent_short         [4];
    bit                    cut_open           [4];  // the last record ended a cut superframe
    longint unsigned       cut_sof_cycle      [4];
    longint unsigned       cut_sof_beats      [4];
    longint unsigned       cut_ends           [4];
    longint unsigned       sof_beats          [4];  // input beats driven at the LLR sof beat
    osd_chan_driver        drv;

    function new(osd_tb_cfg cfg);
      this.cfg = cfg;
      chain = null;
      drv = null;
      for (int c = 0; c < 4; c++) begin
        first_track_cycle[c] = -1;
        hdr_thresh_known[c] = 1'b0;
        sent_watch[c] = 1'b0;
        sent_short_known[c] = 1'b0;
        sent_short[c] = 0;
        cut_open[c] = 1'b0;
        cut_ends[c] = 0;
      end
      reset();
    endfunction

    // global reset: the stream rules start again
    function void reset();
      for (int c = 0; c < 4; c++) begin
        in_sf[c]        = 1'b0;
        beat_idx[c]     = 0;
        have_sts[c]     = 1'b0;
        expect_first[c] = 1'b0;
        sf_sent_last[c] = 1'b0;
        cut_open[c]     = 1'b0;
      end
    endfunction

    // a context leaves OFF: its first status beat has sf_count 1
    function void context_restart(int c);
      have_sts[c]     = 1'b0;
      expect_first[c] = 1'b1;
      cut_open[c]     = 1'b0;
    endfunction

    // osd_demap model queue, popped for every beat, closing beats included,
    // and compared only when the chained model is off
    function void llr_demap_model(osd_llr_beat b);
      int         c = b.lane;
      bit [383:0] exp_data;
      bit [ 10:0] exp_user;
      bit         exp_last;
      int         got = -1;
      if (osd_dm_attached(c) != 0) got = osd_dm_pop_llr(c, exp_data, exp_user, exp_last);
      if (chain != null) return;
      if (got < 0) begin
        model_llr_uncovered[c]++;
      end else begin
        if (got == 0) osd_log::fail($sformatf("lane %0d: LLR beat with no model beat", c));
        else if (exp_data != b.tdata || exp_user != b.tuser || exp_last != b.tlast)
          osd_log::fail($sformatf(
                        "lane %0d cycle %0d: LLR differs from the model\n  dut   %s\n  model %h %0d %h",
                        c,
                        b.cycle,
                        b.image(),
                        exp_user,
                        exp_last,
                        exp_data
                        ));
        model_llr_checked[c]++;
      end
    endfunction

    function void llr(osd_llr_beat b);
      int       c = b.lane;
      bit [7:0] payload;
      bit       mod16;
      bit       sof;
      bit       cut;
      payload = 8'(b.tuser & ((11'd1 << cfg.p) - 11'd1));
      mod16   = b.tuser[cfg.p];
      sof     = b.tuser[cfg.p+1];
      cut     = b.tuser[cfg.p+2];
      llr_beats[c]++;
      llr_demap_model(b);

      // framing
      if (cut) begin
        if (!in_sf[c]) osd_log::fail($sformatf("lane %0d: closing beat outside a superframe", c));
        if (!b.tlast) osd_log::fail($sformatf("lane %0d: closing beat without TLAST", c));
        if (payload != 0 || b.tdata != 0)
          osd_log::fail($sformatf("lane %0d: closing beat carries payload or LLRs", c));
        in_sf[c] = 1'b0;
        cut_sfs[c]++;
        sf_sent_last[c]     = 1'b1;
        sf_cut[c]           = 1'b1;
        sf_sent_mod16[c]    = sf_mod16[c];
        last_tlast_cycle[c] = b.cycle;
        return;
      end
      if (sof) begin
        if (in_sf[c])
          osd_log::fail($sformatf("lane %0d: sof at beat %0d of an open superframe", c, beat_idx[c]
                        ));
        in_sf[c]     = 1'b1;
        sof_cycle[c] = b.cycle;
        sof_beats[c] = drv != null ? drv.beats[c] : 0;
        beat_idx[c]  = 0;
        sf_mod16[c]  = mod16;
        if (first_track_cycle[c] < 0) first_track_cycle[c] = int'(b.cycle);
      end else if (!in_sf[c]) begin
        osd_log::fail($sformatf("lane %0d: LLR beat outside a superframe without sof", c));
        return;
      end
      if (mod16 != sf_mod16[c])
        osd_log::fail($sformatf(
                      "lane %0d: mod16 changed inside a superframe at beat %0d", c, beat_idx[c]));
      for (int j = 0; j < cfg.p; j++) begin
        if (payload[j] != cfg.is_payload(beat_idx[c], j))
          osd_log::fail($sformatf(
                        "lane %0d beat %0d: payload bit %0d is %0d", c, beat_idx[c], j, payload[j]
                        ));
        for (int q = 0; q < 2; q++) begin
          for (int l = 0; l < 4; l++) begin
            bit [5:0] v = b.tdata[48*j+24*q+6*l+:6];
            if (v == 6'b100000)
              osd_log::fail($sformatf(
                            "lane %0d beat %0d: LLR %0d/%0d/%0d is -32", c, beat_idx[c], j, q, l));
            if (!mod16 && l >= 2 && v != 0)
              osd_log::fail(
                  $sformatf(
                  "lane %0d beat %0d: QPSK LLR %0d/%0d/%0d not zero", c, beat_idx[c], j, q, l));
          end
        end
      end
      if (b.tlast != (beat_idx[c] == cfg.beats_per_sf() - 1))
        osd_log::fail($sformatf("lane %0d: TLAST %0d at beat %0d", c, b.tlast, beat_idx[c]));
      if (b.tlast) begin
        in_sf[c] = 1'b0;
        llr_sfs[c]++;
        sf_sent_last[c]     = 1'b1;
        sf_cut[c]           = 1'b0;
        sf_sent_mod16[c]    = sf_mod16[c];
        last_tlast_cycle[c] = b.cycle;
      end
      beat_idx[c]++;
    endfunction

    function void sts(osd_sts_beat b);
      int          c = b.lane;
      osd_status_t r = b.rec;
      sts_beats[c]++;

      if (r.reserved_lo != 0)
        osd_log::fail($sformatf("lane %0d: status reserved bits set %h", c, r));
      // a repaired correction is a correction too
      if (r.err_flags[7:3] > r.slips)
        osd_log::fail($sformatf("lane %0d: %0d repaired of %0d slip corrections", c,
                                r.err_flags[7:3], r.slips));
      // every cycle in CMA restarts the gain
      if (r.state == LOCK_CMA && r.gain != 16'h4000)
        osd_log::fail($sformatf("lane %0d: gain %h in a CMA status record", c, r.gain));
      if (r.state > LOCK_BACKOFF)
        osd_log::fail($sformatf("lane %0d: status state %0d", c, r.state));
      if (r.hdr_matches > 128)
        osd_log::fail($sformatf("lane %0d: hdr_matches %0d", c, r.hdr_matches));
      if (hdr_thresh_known[c] && r.hdr_miss != (r.hdr_matches < hdr_thresh[c]))
        osd_log::fail($sformatf(
                      "lane %0d: hdr_miss %0d with %0d matches, threshold %0d",
                      c,
                      r.hdr_miss,
                      r.hdr_matches,
                      hdr_thresh[c]
                      ));

      // A cut superframe ends once. The superframe after it opens at the next
      // sof beat, at least 8192/P beats after the cut one's, so no record
      // may come before the lane has taken twice 8192/P beats from that
      // sof beat. The 256 beats spare cover a frame lock of a new attempt,
      // which can move the end of the next superframe a little earlier.
      if (sent_watch[c] && cut_open[c] && drv != null &&
          drv.beats[c] + 256 < cut_sof_beats[c] + 2 * longint'(cfg.beats_per_sf())) begin
        cut_ends[c]++;
        osd_log::fail($sformatf(
                      "lane %0d: status record in cycle %0d (sf_count %0d, state %0d) ends again the superframe cut with its sof in cycle %0d, %0d input beats after that sof",
                      c,
                      b.cycle,
                      r.sf_count,
                      r.state,
                      cut_sof_cycle[c],
                      drv.beats[c] - cut_sof_beats[c]
                      ));
      end
      cut_open[c] = 1'b0;

      // a sent superframe ends with its status beat one cycle after TLAST
      if (sf_sent_last[c] && b.cycle == last_tlast_cycle[c] + 1) begin
        if (r.cut != sf_cut[c])
          osd_log::fail(
              $sformatf(
              "lane %0d: status cut %0d after an LLR superframe with cut %0d", c, r.cut, sf_cut[c]
              ));
        if (r.mod16 != sf_sent_mod16[c])
          osd_log::fail(
              $sformatf(
              "lane %0d: status mod16 %0d, LLR superframe mod16 %0d", c, r.mod16, sf_sent_mod16[c]
              ));
        if (!r.framed && r.state == LOCK_TRACK)
          osd_log::fail($sformatf("lane %0d: a sent superframe reports framed clear", c));

        // a superframe is sent whole only by a tracking context with its header
        if (sent_watch[c] && !sf_cut[c]) begin
          sent_whole[c]++;
          if (r.state != LOCK_TRACK)
            osd_log::fail($sformatf(
                          "lane %0d: superframe sent whole, TLAST in cycle %0d, its record in state %0d",
                          c,
                          last_tlast_cycle[c],
                          r.state
                          ));
          else if (r.hdr_matches < sent_matches[c]) begin
            sent_short[c]++;
            if (sent_short_known[c])
              $display("SENT KNOWN context %0d: superframe sent whole in TRACK, TLAST in cycle %0d, with %0d header matches, threshold %0d, excused by the known-issues list",
                       c, last_tlast_cycle[c], r.hdr_matches, sent_matches[c]);
            else
              osd_log::fail($sformatf(
                            "lane %0d: superframe sent whole in TRACK, TLAST in cycle %0d, with %0d header matches, threshold %0d",
                            c,
                            last_tlast_cycle[c],
                            r.hdr_matches,
                            sent_matches[c]
                            ));
          end
        end
        if (sf_cut[c]) begin
          cut_open[c]      = 1'b1;
          cut_sof_cycle[c] = sof_cycle[c];
          cut_sof_beats[c] = sof_beats[c];
        end
        sf_sent_last[c] = 1'b0;
      end else if (in_sf[c] && b.cycle != sof_cycle[c]) begin
        // the status of a superframe that was not sent meets the next sof
        osd_log::fail($sformatf("lane %0d: status beat inside an LLR superframe", c));
      end

      // running counters: sf_count restarts at 1 after OFF or a clear
      if (expect_first[c] && r.sf_count != 1)
        osd_log::fail($sformatf(
                      "lane %0d: first status after enable has sf_count %0d", c, r.sf_count));
      expect_first[c] = 1'b0;
      if (have_sts[c]) begin
        if (r.sf_count != 16'(prev_sts[c].sf_count + 16'd1) && r.sf_count != 1)
          osd_log::fail($sformatf(
                        "lane %0d: sf_count %0d after %0d", c, r.sf_count, prev_sts[c].sf_count));
        if (r.sf_count != 1 &&
            (r.slip_count < prev_sts[c].slip_count || r.lock_count < prev_sts[c].lock_count ||
             r.lol_count < prev_sts[c].lol_count))
          osd_log::fail($sformatf("lane %0d: a saturating counter went down", c));
      end
      prev_sts[c] = r;
      have_sts[c] = 1'b1;

      begin
        bit [127:0] exp_rec;
        int         got = -1;
        if (osd_dm_attached(c) != 0) got = osd_dm_pop_sts(c, exp_rec);
        if (chain != null) return;
        if (got < 0) begin
          model_sts_uncovered[c]++;
        end else begin
          if (got == 0) osd_log::fail($sformatf("lane %0d: status beat with no model beat", c));
          else if (exp_rec != 128'(r))
            osd_log::fail(
                $sformatf(
                "lane %0d: status differs from the model\n  dut   %h\n  model %h", c, r, exp_rec));
          model_sts_checked[c]++;
        end
      end
    endfunction

    function void summary();
      for (int c = 0; c < cfg.nsc; c++) begin
        $display("lane %0d: %0d LLR beats, %0d superframes sent, %0d cut, %0d status beats", c,
                 llr_beats[c], llr_sfs[c], cut_sfs[c], sts_beats[c]);
        $display(
            "lane %0d: model compared %0d LLR and %0d status beats, not covered %0d LLR and %0d status beats",
            c, model_llr_checked[c], model_sts_checked[c], model_llr_uncovered[c],
            model_sts_uncovered[c]);
      end
      if (chain != null)
        $display(
            "MODEL COVERAGE: every cycle of every LLR and status stream is compared with the chained model stepped from the input ports, the APB signals and reset");
      else if (osd_dm_attached(0) != 0)
        $display(
            "MODEL COVERAGE: chained model off; port LLR and status beats are compared with the osd_demap model fed from the osd_demap inputs");
      else
        $display(
            "MODEL NOT COVERED: no model on the LLR path, LLR and status data are checked by the stream rules only");
    endfunction

    // -------------------------------------------------------------------------
    // Chained model
    // -------------------------------------------------------------------------
    function void attach(virtual osd_apb_if apb_vif, virtual osd_port_if vif);
      this.apb_vif = apb_vif;
      this.vif     = vif;
      chain = osd_chain_new(cfg.nsc, cfg.p, cfg.ntaps, cfg.slot_cycles, cfg.lead);
    endfunction

    // The ports are read just after the falling edge, where the driver and the
    // APB master have set the inputs of the cycle and the outputs of the
    // cycle are stable. The model steps one cycle and its LLR and status
    // beats of that cycle are compared with the ports, valid or not.
    task run();
      if (chain == null) return;
      forever begin
        @(negedge vif.clk);
        #1;
        osd_chain_step(chain, int'(vif.in_reset), int'(vif.in_valid), vif.in_x, vif.in_y,
                       int'(apb_vif.psel), int'(apb_vif.penable), int'(apb_vif.pwrite),
                       int'(apb_vif.paddr), int'(apb_vif.pwdata), int'(apb_vif.pstrb));
        for (int c = 0; c < cfg.nsc; c++) begin
          compare_llr(c);
          compare_sts(c);
        end
      end
    endtask

    function void mismatch(int c, string field, string expected, string seen);
      osd_log::fail($sformatf("cycle %0d context %0d (model state %0d): %s expected %s seen %s",
                              vif.cycle, c, osd_chain_state(chain, c), field, expected, seen));
    endfunction

    function void compare_llr(int c);
      bit [383:0] exp_data;
      bit [ 10:0] exp_user;
      bit         exp_last;
      bit [383:0] data = vif.llr_tdata[c];
      bit [ 10:0] user = vif.llr_tuser[c];
      bit         valid = vif.llr_tvalid[c];
      int         exp_valid = osd_chain_llr(chain, c, exp_data, exp_user, exp_last);
      int         shown = 0;
      if (exp_valid != int'(valid)) begin
        mismatch(c, "llr_tvalid", $sformatf("%0d", exp_valid),
                 $sformatf("%0d (tuser %h)", valid, valid ? user : exp_user));
        return;
      end
      if (!valid) return;
      model_llr_checked[c]++;
      if (exp_user != user)
        mismatch(c, "llr_tuser {cut, sof, mod16, payload}", $sformatf("%h", exp_user),
                 $sformatf("%h", user));
      if (exp_last != vif.llr_tlast[c])
        mismatch(c, "llr_tlast", $sformatf("%0d", exp_last), $sformatf("%0d", vif.llr_tlast[c]));
      for (int j = 0; j < cfg.p && shown < 2; j++)
        for (int q = 0; q < 2 && shown < 2; q++)
          for (int l = 0; l < 4 && shown < 2; l++) begin
            int bit_lsb = 48 * j + 24 * q + 6 * l;
            bit signed [5:0] expected = exp_data[bit_lsb+:6];
            bit signed [5:0] seen = data[bit_lsb+:6];
            if (expected != seen) begin
              mismatch(c, $sformatf("llr symbol %0d pol %0d bit %0d", j, q, l),
                       $sformatf("%0d", expected), $sformatf("%0d", seen));
              shown++;
            end
          end
    endfunction

    function void compare_sts(int c);
      bit          [127:0] exp_bits;
      osd_status_t         e;
      osd_status_t         r = osd_status_t'(vif.sts_tdata[c]);
      bit                  valid = vif.sts_tvalid[c];
      int                  exp_valid = osd_chain_sts(chain, c, exp_bits);
      e = osd_status_t'(exp_bits);
      if (exp_valid != int'(valid)) begin
        mismatch(c, "sts_tvalid", $sformatf("%0d", exp_valid), $sformatf("%0d", valid));
        return;
      end
      if (!valid) return;
      model_sts_checked[c]++;
      if (e.sf_count != r.sf_count)
        mismatch(c, "sts.sf_count", $sformatf("%0d", e.sf_count), $sformatf("%0d", r.sf_count));
      if (e.state != r.state)
        mismatch(c, "sts.state", $sformatf("%0d", e.state), $sformatf("%0d", r.state));
      if (e.framed != r.framed)
        mismatch(c, "sts.framed", $sformatf("%0d", e.framed), $sformatf("%0d", r.framed));
      if (e.cut != r.cut) mismatch(c, "sts.cut", $sformatf("%0d", e.cut), $sformatf("%0d", r.cut));
      if (e.hdr_miss != r.hdr_miss)
        mismatch(c, "sts.hdr_miss", $sformatf("%0d", e.hdr_miss), $sformatf("%0d", r.hdr_miss));
      if (e.mod16 != r.mod16)
        mismatch(c, "sts.mod16", $sformatf("%0d", e.mod16), $sformatf("%0d", r.mod16));
      if (e.hdr_matches != r.hdr_matches)
        mismatch(c, "sts.hdr_matches", $sformatf("%0d", e.hdr_matches),
                 $sformatf("%0d", r.hdr_matches));
      if (e.snr != r.snr) mismatch(c, "sts.snr", $sformatf("%0d", e.snr), $sformatf("%0d", r.snr));
      if (e.slip_count != r.slip_count)
        mismatch(c, "sts.slip_count", $sformatf("%0d", e.slip_count),
                 $sformatf("%0d", r.slip_count));
      if (e.slips != r.slips)
        mismatch(c, "sts.slips", $sformatf("%0d", e.slips), $sformatf("%0d", r.slips));
      if (e.err_flags != r.err_flags)
        mismatch(c, "sts.err_flags", $sformatf("%b", e.err_flags), $sformatf("%b", r.err_flags));
      if (e.lock_count != r.lock_count)
        mismatch(c, "sts.lock_count", $sformatf("%0d", e.lock_count),
                 $sformatf("%0d", r.lock_count));
      if (e.lol_count != r.lol_count)
        mismatch(c, "sts.lol_count", $sformatf("%0d", e.lol_count), $sformatf("%0d", r.lol_count));
      if (exp_bits != 128'(r))
        mismatch(c, "sts (whole record)", $sformatf("%h", exp_bits), $sformatf("%h", r));
    endfunction

    function longint unsigned uncovered();
      longint unsigned n = 0;
      for (int c = 0; c < cfg.nsc; c++) n += model_llr_uncovered[c] + model_sts_uncovered[c];
      return n;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Stream monitor, samples the registered outputs at the falling edge
  // ---------------------------------------------------------------------------
  class osd_stream_monitor;
    virtual osd_port_if       vif;
    osd_tb_cfg                cfg;
    osd_scoreboard            sb;
    int                       dump_fd;
    int                       dump_lane;
    bit                 [3:0] dump_lanes;
    int                       ref_fd;
    longint unsigned          ref_lines;
    bit                       ref_mismatch;

    function new(virtual osd_port_if vif, osd_tb_cfg cfg, osd_scoreboard sb);
      string dump_name = "";
      string ref_name = "";
      this.vif  = vif;
      this.cfg  = cfg;
      this.sb   = sb;
      dump_fd   = 0;
      ref_fd    = 0;
      dump_lane = 0;
      void'($value$plusargs("iso_ctx=%d", dump_lane));
      dump_lanes = 4'(1 << dump_lane);
      void'($value$plusargs("iso_lanes=%h", dump_lanes));
      if ($value$plusargs("dump=%s", dump_name)) begin
        dump_fd = $fopen(dump_name, "w");
        if (dump_fd == 0) $fatal(1, "cannot write %s", dump_name);
      end
      if ($value$plusargs("iso_ref=%s", ref_name)) begin
        ref_fd = $fopen(ref_name, "r");
        if (ref_fd == 0) $fatal(1, "cannot read %s", ref_name);
      end
    endfunction

    // A dump of one lane keeps its old lines, and a dump of several names
    // the lane of every line.
    function string lane_image(int lane, string image);
      if (dump_lanes == 4'(1 << dump_lane)) return image;
      return $sformatf("%0d %s", lane, image);
    endfunction

    // Compare one line of the chosen lanes with the reference run.
    function void record(string image);
      if (dump_fd != 0) $fdisplay(dump_fd, "%s", image);
      if (ref_fd != 0 && !ref_mismatch) begin
        string expected;
        if ($fgets(expected, ref_fd) == 0) begin
          osd_log::fail(
              $sformatf(
              "isolation: lanes %b have more beats than the reference run: %s", dump_lanes, image));
          ref_mismatch = 1'b1;
        end else begin
          ref_lines++;
          if (expected.len() > 0 && expected.getc(expected.len() - 1) == "\n")
            expected = expected.substr(0, expected.len() - 2);
          if (expected != image) begin
            osd_log::fail($sformatf(
                          "isolation: lanes %b differ at line %0d\n  ref %s\n  now %s",
                          dump_lanes,
                          ref_lines,
                          expected,
                          image
                          ));
            ref_mismatch = 1'b1;
          end
        end
      end
    endfunction

    function void finish();
      if (dump_fd != 0) $fclose(dump_fd);
      if (ref_fd != 0 && !ref_mismatch) begin
        string extra;
        if ($fgets(extra, ref_fd) != 0)
          osd_log::fail($sformatf(
                        "isolation: reference run has more beats after line %0d", ref_lines));
      end
    endfunction

    // Beats are sampled at the falling edge and handed on just after the
    // rising edge that ends the cycle, once the osd_demap probe has stepped
    // the model for that cycle.
    task run();
      forever begin
        osd_llr_beat llr_beats[$];
        osd_sts_beat sts_beats[$];
        @(negedge vif.clk);
        for (int c = 0; c < cfg.nsc; c++) begin
          if (vif.llr_tvalid[c]) begin
            osd_llr_beat b = new();
            b.lane  = c;
            b.cycle = vif.cycle;
            b.tdata = vif.llr_tdata[c];
            b.tuser = vif.llr_tuser[c];
            b.tlast = vif.llr_tlast[c];
            llr_beats.push_back(b);
          end
          if (vif.sts_tvalid[c]) begin
            osd_sts_beat s = new();
            s.lane  = c;
            s.cycle = vif.cycle;
            s.rec   = osd_status_t'(vif.sts_tdata[c]);
            sts_beats.push_back(s);
          end
        end
        @(posedge vif.clk);
        #1;
        foreach (llr_beats[i]) begin
          sb.llr(llr_beats[i]);
          if (dump_lanes[llr_beats[i].lane])
            record(lane_image(llr_beats[i].lane, llr_beats[i].image()));
        end
        foreach (sts_beats[i]) begin
          sb.sts(sts_beats[i]);
          if (dump_lanes[sts_beats[i].lane])
            record(lane_image(sts_beats[i].lane, sts_beats[i].image()));
        end
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Top-level tests, selected by +test=
  // ---------------------------------------------------------------------------
  class osd_test;
    localparam int CLK_PERIOD = 2500;

    osd_tb_cfg                cfg;
    virtual osd_apb_if        apb_vif;
    virtual osd_port_if       vif;
    osd_apb_master            apb;
    osd_chan_driver           drv;
    osd_scoreboard            sb;
    osd_stream_monitor        mon;
    osd_rng                   rng;
    longint unsigned          edge_r;  // cycle count at edge R of the last reset
    bit                 [1:0] mod16_mask                                         [4];
    bit                       has_file                                           [4];
    bit                       force_lol_saturated;  // read by tb_osd

    // lock state seen through APB, one entry per change
    typedef struct {
      osd_lock_e       from;
      osd_lock_e       to;
      longint unsigned lo;  // first cycle that can show the new state
      longint unsigned hi;  // cycle of the read that showed it
    } osd_move_t;

    osd_lock_e       seen_state [4];
    bit              seen_framed[4];
    longint unsigned seen_cycle [4];
    osd_move_t       moves      [4][$];

    function new(osd_tb_cfg cfg, virtual osd_apb_if apb_vif, virtual osd_port_if vif);
      this.cfg     = cfg;
      this.apb_vif = apb_vif;
      this.vif     = vif;

      // per-lane case, +case<c>=<name> over +case=<name>
      for (int c = 0; c < cfg.nsc; c++) begin
        string name;
        if ($value$plusargs($sformatf("case%0d=%%s", c), name)) begin
          cfg.stim[c] = $sformatf("%s/%s.sc%0d.stim", cfg.case_dir, name, c);
          cfg.read_meta($sformatf("%s/%s.sc%0d.meta", cfg.case_dir, name, c), c);
        end
      end

      apb = new(apb_vif);
      drv = new(vif, cfg);
      sb  = new(cfg);
      sb.drv = drv;
      mon = new(vif, cfg, sb);
      rng = new(64'(cfg.seed) + 64'h1000);
      for (int c = 0; c < 4; c++) begin
        has_file[c]    = drv.from_file[c];
        seen_state[c]  = LOCK_OFF;
        seen_framed[c] = 1'b0;
        seen_cycle[c]  = 0;
      end
      force_lol_saturated = 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Reset
    // -------------------------------------------------------------------------
    function void check_quiet(string where);
      if (apb_vif.pready || vif.llr_tvalid != 0 || vif.sts_tvalid != 0 || vif.irq)
        osd_log::fail($sformatf(
                      "%s: PREADY %0d, llr_tvalid %b, sts_tvalid %b, irq %0d",
                      where,
                      apb_vif.pready,
                      vif.llr_tvalid,
                      vif.sts_tvalid,
                      vif.irq
                      ));
    endfunction

    // rst_n falls at a random point of a cycle, with traffic running
    task assert_reset();
      @(posedge vif.clk);
      #(rng.range(1, CLK_PERIOD - 1));
      vif.rst_n = 1'b0;
      #1;
      check_quiet("at the assertion of rst_n");
      sb.reset();
    endtask

    // rst_n rises at a random point of a cycle. With first_access set, a read
    // of ID has its setup phase at edge R and its access phase at R + 1, and
    // every random lane drives a valid beat at edge R + 1.
    task release_reset(bit first_access);
      bit          [31:0] rdata;
      bit                 err;
      int unsigned        waits;
      @(posedge vif.clk);
      #(rng.range(1, CLK_PERIOD - 1));
      vif.rst_n = 1'b1;
      @(posedge vif.clk);
      @(negedge vif.clk);
      check_quiet("one edge after the rise of rst_n");
      drv.force_cycle = vif.cycle + 1;
      edge_r = vif.cycle + 1;
      if (first_access) begin
        apb.access(1'b0, osd_regmap::ID, 32'h0, rdata, err, 1'b1, waits);
        if (waits != 0)
          osd_log::fail($sformatf("first access after reset took %0d wait states", waits));
        if (err || rdata != osd_regmap::ID_VALUE)
          osd_log::fail($sformatf("first access after reset read ID %h, PSLVERR %0d", rdata, err));
        else
          osd_log::note(
              "APB read of ID with its access phase at edge R + 1 completed without wait states");
      end else begin
        @(negedge vif.clk);
      end
    endtask

    task wait_cycles(longint unsigned n);
      repeat (n) @(negedge vif.clk);
    endtask

    // -------------------------------------------------------------------------
    // Register helpers
    // -------------------------------------------------------------------------
    task check_reg(bit [11:0] addr, bit [31:0] expected, string name);
      bit [31:0] v;
      apb.read(addr, v);
      if (v != expected)
        osd_log::fail($sformatf("%s (%h) reads %h, expected %h", name, addr, v, expected));
    endtask

    task check_reset_values();
      bit [31:0] build0 = 32'(cfg.nsc) | (32'(cfg.p) << 8) | (32'(cfg.ntaps) << 16);
      bit [31:0] build1 = 32'(cfg.slot_cycles) | (32'(cfg.lead) << 8);
      bit [31:0] table_value = osd_regmap::table_reset(cfg.nsc);
      check_reg(osd_regmap::ID, osd_regmap::ID_VALUE, "ID");
      check_reg(osd_regmap::BUILD0, build0, "BUILD0");
      check_reg(osd_regmap::BUILD1, build1, "BUILD1");
      check_reg(osd_regmap::TABLE_APPLY, 0, "TABLE_APPLY");
      check_reg(osd_regmap::SLOT_TABLE0, table_value, "SLOT_TABLE0");
      check_reg(osd_regmap::SLOT_TABLE1, table_value, "SLOT_TABLE1");
      check_reg(osd_regmap::CAPS, 32'h0808_0808, "CAPS");
      check_reg(osd_regmap::BACKOFF, 32'h0000_0604, "BACKOFF");
      check_reg(osd_regmap::ACQ_WINDOW, 32'(cfg.acq_window_reset()), "ACQ_WINDOW");
      check_reg(osd_regmap::WATCHDOG, 4096, "WATCHDOG");
      check_reg(osd_regmap::FOE_LIMIT, 2048, "FOE_LIMIT");
      check_reg(osd_regmap::FOE_THRESH, 32'h0800, "FOE_THRESH");
      check_reg(osd_regmap::SING_THRESH, 32'h1999, "SING_THRESH");
      check_reg(osd_regmap::IRQ_STATUS, 0, "IRQ_STATUS");
      for (int c = 0; c < cfg.nsc; c++) begin
        string n = $sformatf("context %0d ", c);
        check_reg(osd_regmap::ctx(c, osd_regmap::CTRL), 0, {n, "CTRL"});
        check_reg(osd_regmap::ctx(c, osd_regmap::APPLY), 0, {n, "APPLY"});
        check_reg(osd_regmap::ctx(c, osd_regmap::STEPS), cfg.steps_reset(), {n, "STEPS"});
        check_reg(osd_regmap::ctx(c, osd_regmap::TR_GAINS), 32'h100b_110c, {n, "TR_GAINS"});
        check_reg(osd_regmap::ctx(c, osd_regmap::LOOP_GAINS), 32'h090a_0804, {n, "LOOP_GAINS"});
        check_reg(osd_regmap::ctx(c, osd_regmap::CPR), 32'h0004_0320, {n, "CPR"});
        check_reg(osd_regmap::ctx(c, osd_regmap::LLR), 32'h0080_6020, {n, "LLR"});
        check_reg(osd_regmap::ctx(c, osd_regmap::SNR_THRESH), 32'h0000_0a00, {n, "SNR_THRESH"});
        check_reg(osd_regmap::ctx(c, osd_regmap::CMA_THRESH), 32'h0000_3600, {n, "CMA_THRESH"});
        check_reg(osd_regmap::ctx(c, osd_regmap::CMA_UPDATES), cfg.cma_updates_reset(), {n, "CMA_UPDATES"});
        check_reg(osd_regmap::ctx(c, osd_regmap::SYNC_UPDATES), cfg.sync_updates_reset(), {n, "SYNC_UPDATES"});
        check_reg(osd_regmap::ctx(c, osd_regmap::TED), 32'h0000_0c20, {n, "TED"});
        check_reg(osd_regmap::ctx(c, osd_regmap::STEPS_16QAM), cfg.steps_16qam_reset(), {n, "STEPS_16QAM"});
        check_reg(osd_regmap::ctx(c, osd_regmap::STATE), 0, {n, "STATE"});
        check_reg(osd_regmap::ctx(c, osd_regmap::NCO_WORD), 0, {n, "NCO_WORD"});
        check_reg(osd_regmap::ctx(c, osd_regmap::FOE_WORD), 0, {n, "FOE_WORD"});
        check_reg(osd_regmap::ctx(c, osd_regmap::SNR), 0, {n, "SNR"});
        check_reg(osd_regmap::ctx(c, osd_regmap::SLIP_COUNT), 0, {n, "SLIP_COUNT"});
        check_reg(osd_regmap::ctx(c, osd_regmap::LOCK_COUNT), 0, {n, "LOCK_COUNT"});
        check_reg(osd_regmap::ctx(c, osd_regmap::ATTEMPTS), 0, {n, "ATTEMPTS"});
        check_reg(osd_regmap::ctx(c, osd_regmap::INT_STATUS), 0, {n, "INT_STATUS"});
        check_reg(osd_regmap::ctx(c, osd_regmap::INT_ENABLE), 0, {n, "INT_ENABLE"});
      end
    endtask

    // unmapped addresses, read-only registers and absent context pages
    task check_errors();
      bit [31:0] v;
      apb.read(12'h03c, v, 1'b1);
      if (v != 0) osd_log::fail($sformatf("unmapped 03c reads %h", v));
      apb.read(12'h0fc, v, 1'b1);
      apb.write(osd_regmap::ID, 32'hffff_ffff, 1'b1);
      check_reg(osd_regmap::ID, osd_regmap::ID_VALUE, "ID after a refused write");
      apb.write(osd_regmap::ctx(0, osd_regmap::STATE), 32'h7, 1'b1);
      apb.read(osd_regmap::ctx(0, 12'h5c), v, 1'b1);
      for (int c = cfg.nsc; c < 4; c++) begin
        apb.read(osd_regmap::ctx(c, osd_regmap::CTRL), v, 1'b1);
        if (v != 0) osd_log::fail($sformatf("absent context %0d CTRL reads %h", c, v));
        apb.write(osd_regmap::ctx(c, osd_regmap::CTRL), 32'h1, 1'b1);
      end
      // shadow write and read back, APPLY clear so nothing is copied
      for (int c = 0; c < cfg.nsc; c++) begin
        bit [31:0] value = 32'h0003_0500 | 32'(rng.range(1, 32));
        apb.write(osd_regmap::ctx(c, osd_regmap::CPR), value);
        check_reg(osd_regmap::ctx(c, osd_regmap::CPR), value, "CPR shadow");
        apb.write(osd_regmap::ctx(c, osd_regmap::CPR), 32'h0004_0320);
      end
    endtask

    task read_state(int c, output osd_lock_e state, output bit framed);
      bit [31:0] v;
      apb.read(osd_regmap::ctx(c, osd_regmap::STATE), v);
      state  = osd_lock_e'(v[2:0]);
      framed = v[4];
    endtask

    // write the control shadow and apply it
    task control(int c, bit enable, bit mod16, bit soft_reset = 1'b0, bit from_off = 1'b0);
      bit [31:0] ctrl = {29'h0, soft_reset, mod16, enable};
      apb.write(osd_regmap::ctx(c, osd_regmap::CTRL), ctrl);
      apb.write(osd_regmap::ctx(c, osd_regmap::APPLY), 32'h1);
      if (enable && from_off) sb.context_restart(c);
    endtask

    task wait_apply(int c, longint unsigned limit);
      bit              [31:0] v;
      longint unsigned        start = vif.cycle;
      do begin
        apb.read(osd_regmap::ctx(c, osd_regmap::APPLY), v);
        if (vif.cycle - start > limit) begin
          osd_log::fail($sformatf("context %0d APPLY still pending after %0d cycles", c, limit));
          return;
        end
      end while (v[0]);
    endtask

    // modulation of a context: +mod16=<mask> or else the case metadata
    function bit mod16_of(int c);
      int mask = 0;
      if ($value$plusargs("mod16=%h", mask)) return mask[c];
      return cfg.mod16[c];
    endfunction

    // ROT and CMA_UPDATES of a context from +ctx_rot and +ctx_cma_updates,
    // written before its enable
    task write_ctx_settings(int c);
      bit [31:0] rot;
      bit [31:0] cma_updates;
      if ($value$plusargs("ctx_rot=%h", rot)) apb.write(osd_regmap::ctx(c, osd_regmap::ROT), rot);
      if ($value$plusargs("ctx_cma_updates=%d", cma_updates))
        apb.write(osd_regmap::ctx(c, osd_regmap::CMA_UPDATES), cma_updates);
    endtask

    // every context of the set on, starting from OFF, each applied within a
    // few cycles
    task enable_all(bit [3:0] set = 4'hF);
      for (int c = 0; c < cfg.nsc; c++) begin
        osd_lock_e state;
        bit        framed;
        if (!set[c]) continue;
        write_ctx_settings(c);
        control(c, 1'b1, mod16_of(c), 1'b0, 1'b1);
        wait_apply(c, 16);
        read_state(c, state, framed);
        if (state == LOCK_OFF) osd_log::fail($sformatf("context %0d still OFF after enable", c));
      end
    endtask

    function longint unsigned sf_cycles();
      return longint'(cfg.beats_per_sf()) * 1000 / longint'(cfg.valid_permille) + 64;
    endfunction

    // -------------------------------------------------------------------------
    // Lane sources, round ticks and lock state polling
    // -------------------------------------------------------------------------
    // A lane on noise plays its seeded random beats instead of its case file.
    function void lane_noise(int c, bit on);
      drv.from_file[c] = has_file[c] && !on;
    endfunction

    function longint unsigned round_cycles();
      return 16 * longint'(cfg.slot_cycles);
    endfunction

    // first round tick at or after cycle t; the round counter is zero in
    // cycle edge_r and every round after it
    function longint unsigned tick_from(longint unsigned t);
      longint unsigned r = round_cycles();
      if (t <= edge_r) return edge_r;
      return edge_r + (t - edge_r + r - 1) / r * r;
    endfunction

    function longint unsigned symbols_since(int c, longint unsigned beats);
      return (drv.beats[c] - beats) * longint'(cfg.p);
    endfunction

    // cycles that carry a number of symbols on one lane, with the valid gaps
    function longint unsigned symbol_cycles(longint unsigned symbols);
      return symbols * 1000 / longint'(cfg.p) / longint'(cfg.valid_permille) + 256;
    endfunction

    // one STATE read; a change is logged with the cycles that bound it
    task sample_state(int c);
      osd_lock_e       state;
      bit              framed;
      longint unsigned at;
      read_state(c, state, framed);
      at = vif.cycle - 1;
      if (state != seen_state[c]) begin
        osd_move_t m;
        m.from = seen_state[c];
        m.to   = state;
        m.lo   = seen_cycle[c] + 1;
        m.hi   = at;
        moves[c].push_back(m);
      end
      seen_state[c]  = state;
      seen_framed[c] = framed;
      seen_cycle[c]  = at;
    endtask

    task read_counts(int c, output int lock_count, output int lol_count, output int attempts,
                     output int failures);
      bit [31:0] v;
      apb.read(osd_regmap::ctx(c, osd_regmap::LOCK_COUNT), v);
      lock_count = int'(v[15:0]);
      lol_count  = int'(v[31:16]);
      apb.read(osd_regmap::ctx(c, osd_regmap::ATTEMPTS), v);
      attempts = int'(v[15:0]);
      failures = int'(v[31:16]);
    endtask

    // enable a set of contexts in one burst, shadows first
    task enable_set(bit [3:0] set, output longint unsigned start_beats[4]);
      for (int c = 0; c < cfg.nsc; c++)
        if (set[c]) apb.write(osd_regmap::ctx(c, osd_regmap::CTRL), 32'h1 | (32'(mod16_of(c)) << 1));
      for (int c = 0; c < cfg.nsc; c++) begin
        start_beats[c] = drv.beats[c];
        if (!set[c]) continue;
        sb.context_restart(c);
        apb.write(osd_regmap::ctx(c, osd_regmap::APPLY), 32'h1);
        start_beats[c] = drv.beats[c];
        seen_state[c]  = LOCK_OFF;
        seen_cycle[c]  = vif.cycle;
      end
    endtask

    // Poll until every context of the set is in TRACK or the symbol limit
    // passes; contexts of watch are polled too. Symbols to TRACK, or -1.
    task wait_track(bit [3:0] set, bit [3:0] watch, longint unsigned start_beats[4],
                    longint unsigned limit_symbols, output longint symbols[4]);
      longint unsigned limit = vif.cycle + symbol_cycles(limit_symbols);
      int              left = 0;
      for (int c = 0; c < cfg.nsc; c++) begin
        symbols[c] = -1;
        if (set[c]) left++;
      end
      while (left > 0 && vif.cycle < limit) begin
        for (int c = 0; c < cfg.nsc; c++) begin
          osd_lock_e was = seen_state[c];
          if (!(set[c] || watch[c]) || (set[c] && symbols[c] >= 0)) continue;
          sample_state(c);
          if (seen_state[c] != was)
            $display("STATE context %0d: %s after %0d symbols (cycle %0d)", c,
                     seen_state[c].name(), symbols_since(c, start_beats[c]), seen_cycle[c]);
          if (set[c] && seen_state[c] == LOCK_TRACK) begin
            symbols[c] = longint'(symbols_since(c, start_beats[c]));
            left--;
          end
        end
      end
    endtask

    // TRACK again within the lone target once a blocking setting is lifted
    task reacquire(int c, string test, string setting);
      longint unsigned start_beats[4];
      longint          symbols[4];
      start_beats[c] = drv.beats[c];
      wait_track(4'(1 << c), '0, start_beats, 65536, symbols);
      if (symbols[c] < 0)
        osd_log::fail($sformatf("%s: context %0d not in TRACK after %s", test, c, setting));
      else
        $display("%s: context %0d in TRACK after %0d symbols", setting, c, symbols[c]);
    endtask

    // wait for APPLY to clear so that the next shadow write is accepted
    task wait_free(int c);
      wait_apply(c, 3 * sf_cycles() + 8192);
    endtask

    task wait_until(longint unsigned cycle);
      while (vif.cycle < cycle) @(negedge vif.clk);
    endtask

    // -------------------------------------------------------------------------
    // smoke
    // -------------------------------------------------------------------------
    task test_smoke();
      longint unsigned sts_before[4];
      check_reset_values();
      check_errors();
      enable_all();
      for (int c = 0; c < cfg.nsc; c++) sts_before[c] = sb.sts_beats[c];

      // a pending APPLY refuses shadow writes until the boundary copy
      apb.write(osd_regmap::ctx(0, osd_regmap::APPLY), 32'h1);
      apb.write(osd_regmap::ctx(0, osd_regmap::CTRL), 32'h1 | (32'(mod16_of(0)) << 1), 1'b1);
      apb.write(osd_regmap::ctx(0, osd_regmap::APPLY), 32'h1);
      wait_apply(0, sf_cycles() + 100);

      wait_cycles(3 * sf_cycles());
      for (int c = 0; c < cfg.nsc; c++) begin
        osd_lock_e state;
        bit        framed;
        read_state(c, state, framed);
        $display("context %0d: state %s framed %0d, %0d status beats, %0d LLR beats", c,
                 state.name(), framed, sb.sts_beats[c] - sts_before[c], sb.llr_beats[c]);
        if (sb.sts_beats[c] - sts_before[c] < 2)
          osd_log::fail($sformatf(
                        "context %0d: %0d status beats in three superframes",
                        c,
                        sb.sts_beats[c] - sts_before[c]
                        ));
      end
    endtask

    // -------------------------------------------------------------------------
    // reset_mid_traffic
    // -------------------------------------------------------------------------
    task test_reset_mid_traffic();
      int resets = 3;
      void'($value$plusargs("resets=%d", resets));
      enable_all();
      for (int r = 0; r < resets; r++) begin
        longint unsigned sts_before[4];
        wait_cycles(longint'(rng.range(10, int'(sf_cycles()) + 200)));
        assert_reset();
        wait_cycles(longint'(rng.range(0, 20)));
        check_quiet("in reset");
        release_reset(1'b1);
        osd_log::note($sformatf("reset %0d released, edge R at cycle %0d", r, edge_r));
        check_reset_values();
        for (int c = 0; c < cfg.nsc; c++) sts_before[c] = sb.sts_beats[c];
        wait_cycles(sf_cycles() + 100);
        for (int c = 0; c < cfg.nsc; c++)
        if (sb.sts_beats[c] != sts_before[c])
          osd_log::fail($sformatf("context %0d: status beats while OFF after reset", c));
        enable_all();
        for (int c = 0; c < cfg.nsc; c++) sts_before[c] = sb.sts_beats[c];
        wait_cycles(2 * sf_cycles());
        for (int c = 0; c < cfg.nsc; c++)
        if (sb.sts_beats[c] == sts_before[c])
          osd_log::fail($sformatf("context %0d: no status beat after re-enable", c));
      end
    endtask

    // Context c in a list of single digits such as "0,2"
    function automatic bit listed(string contexts, int c);
      for (int i = 0; i < contexts.len(); i++)
        if (contexts[i] == byte'("0" + c)) return 1'b1;
      return 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // acq_all: time from enable to TRACK, in input symbols
    // -------------------------------------------------------------------------
    // Enable the active contexts together, shadows first and then the APPLY
    // bits back to back, and time each one to TRACK from its APPLY or from
    // the given start beats. Every time is held to the target.
    task acquire(bit active[4], string label, bit from_enable, ref longint unsigned start_beats[4]);
      string           known_target = "";
      longint unsigned target;
      longint unsigned symbols    [4];
      bit              done       [4];
      osd_lock_e       last_state [4];
      bit              last_framed[4];
      int              left = 0;
      int              lone = -1;
      longint unsigned limit;
      void'($value$plusargs("acq_lone=%d", lone));
      void'($value$plusargs("known_target=%s", known_target));
      target = (lone >= 0) ? 32768 : 65536;
      limit  = vif.cycle + target * 4 / longint'(cfg.p) + 4096;
      for (int c = 0; c < cfg.nsc; c++) begin
        done[c]        = 1'b0;
        last_state[c]  = LOCK_OFF;
        last_framed[c] = 1'b0;
        if (active[c]) left++;
      end
      // enable together: shadows first, then the APPLY bits back to back
      if (from_enable) begin
        for (int c = 0; c < cfg.nsc; c++) begin
          if (!active[c]) continue;
          write_ctx_settings(c);
          apb.write(osd_regmap::ctx(c, osd_regmap::CTRL), 32'h1 | (32'(mod16_of(c)) << 1));
        end
        for (int c = 0; c < cfg.nsc; c++) begin
          if (!active[c]) continue;
          sb.context_restart(c);
          apb.write(osd_regmap::ctx(c, osd_regmap::APPLY), 32'h1);
          start_beats[c] = drv.beats[c];
        end
      end
      while (left > 0 && vif.cycle < limit) begin
        for (int c = 0; c < cfg.nsc; c++) begin
          osd_lock_e state;
          bit        framed;
          if (!active[c] || done[c]) continue;
          read_state(c, state, framed);
          if (state != last_state[c] || framed != last_framed[c]) begin
            $display("ACQ context %0d: %s framed %0d after %0d symbols", c, state.name(), framed,
                     (drv.beats[c] - start_beats[c]) * longint'(cfg.p));
            last_state[c]  = state;
            last_framed[c] = framed;
          end
          if (state == LOCK_TRACK) begin
            done[c]    = 1'b1;
            symbols[c] = (drv.beats[c] - start_beats[c]) * longint'(cfg.p);
            left--;
          end
        end
      end
      for (int c = 0; c < cfg.nsc; c++) begin
        bit [31:0] attempts;
        bit [31:0] foe;
        bit [31:0] snr;
        if (!active[c]) continue;
        apb.read(osd_regmap::ctx(c, osd_regmap::ATTEMPTS), attempts);
        apb.read(osd_regmap::ctx(c, osd_regmap::FOE_WORD), foe);
        apb.read(osd_regmap::ctx(c, osd_regmap::SNR), snr);
        $display("ACQ context %0d: %0d attempts, %0d failures, FOE_WORD %h, SNR %0d/256 dB", c,
                 attempts[15:0], attempts[31:16], foe, $signed(snr[15:0]));
        if (!done[c]) begin
          osd_log::fail($sformatf(
                        "context %0d: not in TRACK after %0d symbols %s, target %0d",
                        c,
                        (drv.beats[c] - start_beats[c]) * longint'(cfg.p),
                        label,
                        target
                        ));
        end else begin
          $display("ACQ context %0d: TRACK after %0d symbols %s, target %0d, %s", c, symbols[c],
                   label, target, symbols[c] <= target ? "met" : "MISSED");
          // a miss on the known-issues list is excused, and only the figure
          if (!listed(known_target, c)) begin
            if (symbols[c] > target)
              osd_log::fail($sformatf("context %0d: acquisition target missed %s", c, label));
          end else if (symbols[c] > target) begin
            $display("ACQ KNOWN context %0d: target missed, excused by the known-issues list", c);
          end else begin
            $display("ACQ EXEMPTION NOT NEEDED context %0d: target %0d is met", c, target);
          end
        end
      end
    endtask

    // With +acq_again=<n> the active contexts are disabled once in TRACK
    // and enabled again, n times, and each acquisition is timed. With
    // +case_return=<name> every active lane then plays noise beats for
    // +dark_sfs superframes (4) and its return case, and the context is
    // timed from the first beat of the return.
    task test_acq_all();
      int              lone = -1;
      int              again = 0;
      int              spell_sfs = 4;
      string           back = "";
      bit              active     [4];
      longint unsigned start_beats[4];
      longint unsigned spell_end;
      void'($value$plusargs("acq_lone=%d", lone));
      void'($value$plusargs("acq_again=%d", again));
      void'($value$plusargs("dark_sfs=%d", spell_sfs));
      void'($value$plusargs("case_return=%s", back));
      for (int c = 0; c < cfg.nsc; c++) active[c] = (lone < 0) || (lone == c);
      acquire(active, "from enable", 1'b1, start_beats);

      // disable and enable again
      for (int k = 1; k <= again; k++) begin
        for (int c = 0; c < cfg.nsc; c++) begin
          if (!active[c]) continue;
          wait_free(c);
          control(c, 1'b0, mod16_of(c));
        end
        for (int c = 0; c < cfg.nsc; c++) begin
          osd_lock_e state;
          bit        framed;
          if (!active[c]) continue;
          wait_free(c);
          do read_state(c, state, framed); while (state != LOCK_OFF);
        end
        acquire(active, $sformatf("from enable %0d", k + 1), 1'b1, start_beats);
      end

      // noise, then the return case
      if (back != "") begin
        bit left_track[4] = '{default: 1'b0};
        wait_cycles(sf_cycles());
        spell_end = vif.cycle + longint'(spell_sfs) * sf_cycles();
        for (int c = 0; c < cfg.nsc; c++) if (active[c]) lane_noise(c, 1'b1);
        while (vif.cycle < spell_end) begin
          for (int c = 0; c < cfg.nsc; c++) begin
            if (!active[c]) continue;
            sample_state(c);
            if (seen_state[c] != LOCK_TRACK) left_track[c] = 1'b1;
          end
        end
        for (int c = 0; c < cfg.nsc; c++) begin
          if (!active[c]) continue;
          if (!left_track[c])
            osd_log::fail($sformatf("acq_all: context %0d stayed in TRACK on noise", c));
          drv.play(c, $sformatf("%s/%s.sc%0d.stim", cfg.case_dir, back, c));
          start_beats[c] = drv.beats[c];
        end
        acquire(active, "from the return", 1'b0, start_beats);
      end
    endtask

    // -------------------------------------------------------------------------
    // isolation: run twice, the second run disturbs the other contexts
    // -------------------------------------------------------------------------
    // Sweep steps, run by the other contexts after the chosen one tracks.
    // Track A ends on a leaf that never converges, so it runs last when one
    // context takes several tracks.
    typedef enum int {
      ISO_DISABLE,
      ISO_ENABLE,
      ISO_NEVER,
      ISO_SOFT_RESET,
      ISO_MOD_CHANGE,
      ISO_MOD_RESTORE,
      ISO_MUTE,
      ISO_NOISE,
      ISO_FILE
    } osd_iso_step_e;

    bit iso_mod16[4];

    task iso_step(int c, osd_iso_step_e step);
      osd_log::note($sformatf("isolation: context %0d %s", c, step.name()));
      case (step)
        ISO_DISABLE: begin
          wait_free(c);
          control(c, 1'b0, iso_mod16[c]);
        end
        ISO_ENABLE: begin
          wait_free(c);
          control(c, 1'b1, iso_mod16[c], 1'b0, 1'b1);
        end
        ISO_NEVER: lane_noise(c, 1'b1);
        ISO_SOFT_RESET: begin
          wait_free(c);
          control(c, 1'b1, iso_mod16[c], 1'b1);
        end
        ISO_MOD_CHANGE: begin
          if (!$test$plusargs("iso_no_mod")) begin
            iso_mod16[c] = !iso_mod16[c];
            wait_free(c);
            control(c, 1'b1, iso_mod16[c]);
          end
        end
        ISO_MOD_RESTORE: begin
          iso_mod16[c] = mod16_of(c);
          wait_free(c);
          control(c, 1'b1, iso_mod16[c], 1'b1);
        end
        ISO_MUTE: drv.mute[c] = 1'b1;
        ISO_NOISE: begin
          drv.mute[c] = 1'b0;
          lane_noise(c, 1'b1);
        end
        ISO_FILE: lane_noise(c, 1'b0);
        default: ;
      endcase
    endtask

    task test_isolation();
      int              chosen = 0;
      int              variant = 0;
      int              sfs = 3;
      bit              sweep;
      longint unsigned limit;
      longint unsigned stop_at;
      longint unsigned phase_cycles;
      osd_lock_e       state;
      bit              framed;
      int              others[$];
      osd_iso_step_e   plan[4][$];
      int              phases = 0;
      osd_iso_step_e   tracks[3][3] = '{
          '{ISO_MUTE, ISO_NOISE, ISO_FILE},
          '{ISO_SOFT_RESET, ISO_MOD_CHANGE, ISO_MOD_RESTORE},
          '{ISO_DISABLE, ISO_ENABLE, ISO_NEVER}
      };
      void'($value$plusargs("iso_ctx=%d", chosen));
      void'($value$plusargs("iso_variant=%d", variant));
      void'($value$plusargs("iso_sfs=%d", sfs));
      sweep = $test$plusargs("iso_sweep");
      if (chosen >= cfg.nsc) $fatal(1, "isolation: context %0d not in the build", chosen);

      // sweep plan: track t goes to other (t + variant) mod the number of others
      for (int c = 0; c < cfg.nsc; c++) begin
        iso_mod16[c] = mod16_of(c);
        if (c != chosen) others.push_back(c);
      end
      if (sweep) begin
        for (int t = 0; t < 3; t++) begin
          int o = others[(t + (variant > 1 ? variant : 0)) % others.size()];
          foreach (tracks[t][s]) plan[o].push_back(tracks[t][s]);
        end
        foreach (others[i]) if (plan[others[i]].size() > phases) phases = plan[others[i]].size();
      end

      enable_all();
      limit = vif.cycle + 65536 * 2 / longint'(cfg.p) + 8192;
      do begin
        read_state(chosen, state, framed);
      end while (state != LOCK_TRACK && vif.cycle < limit);
      if (state != LOCK_TRACK) begin
        osd_log::fail($sformatf("isolation: context %0d never reached TRACK", chosen));
        return;
      end
      osd_log::note($sformatf("isolation: context %0d in TRACK at cycle %0d", chosen, vif.cycle));
      phase_cycles = sf_cycles();
      stop_at = vif.cycle + longint'(sfs) * sf_cycles();
      if (sweep && vif.cycle + longint'(phases + 2) * phase_cycles > stop_at)
        stop_at = vif.cycle + longint'(phases + 2) * phase_cycles;

      if (variant == 1) begin
        int k = 0;
        for (int c = 0; c < cfg.nsc; c++) begin
          if (c == chosen) continue;
          case (k % 4)
            0: control(c, 1'b0, 1'b0);  // disable
            1: control(c, 1'b1, !mod16_of(c), 1'b1);  // soft reset, other modulation
            2: drv.mute[c] = 1'b1;  // outage
            3: control(c, 1'b1, !mod16_of(c));  // modulation change
          endcase
          k++;
        end
        wait_cycles(sf_cycles() / 2);
        for (int c = 0; c < cfg.nsc; c++) begin
          if (c == chosen) continue;
          drv.mute[c] = 1'b0;
          wait_free(c);
          control(c, 1'b1, mod16_of(c), 1'b1);
        end
      end else if (variant > 1) begin
        longint unsigned start = vif.cycle;
        if (!sweep) $fatal(1, "isolation: variant %0d needs +iso_sweep", variant);
        for (int s = 0; s < phases; s++) begin
          wait_until(start + longint'(s) * phase_cycles);
          foreach (others[i]) if (s < plan[others[i]].size()) iso_step(others[i], plan[others[i]][s]);
        end
      end
      wait_until(stop_at);
      read_state(chosen, state, framed);
      if (state != LOCK_TRACK)
        osd_log::fail($sformatf("isolation: context %0d left TRACK (%s)", chosen, state.name()));
      if (sb.llr_sfs[chosen] == 0)
        osd_log::fail($sformatf("isolation: context %0d sent no whole superframe", chosen));
    endtask

    // -------------------------------------------------------------------------
    // dark_return: a tracking leaf on noise beats, back at another clock offset
    // -------------------------------------------------------------------------
    // The reference run (variant 0) keeps the leaf on its case. The other run
    // feeds it noise beats, then the return case, and compares the streams of
    // every other context with the reference run.
    task test_dark_return();
      int              dark = 1;
      int              variant = 0;
      int              spell_sfs = 4;
      string           back = "";
      bit        [3:0] all = 4'((1 << cfg.nsc) - 1);
      bit        [3:0] others;
      bit              left_track = 1'b0;
      longint unsigned start_beats[4];
      longint          symbols[4];
      longint unsigned spell_end;
      longint unsigned stop_at;
      void'($value$plusargs("dark_ctx=%d", dark));
      void'($value$plusargs("iso_variant=%d", variant));
      void'($value$plusargs("dark_sfs=%d", spell_sfs));
      void'($value$plusargs("case_return=%s", back));
      if (dark >= cfg.nsc || cfg.nsc < 2 || back == "")
        $fatal(1, "dark_return: needs +dark_ctx=<c> of the build, a neighbour and +case_return");
      others = all & ~4'(1 << dark);
      mon.dump_lanes = others;

      // every context in TRACK, then one superframe more
      enable_set(all, start_beats);
      wait_track(all, '0, start_beats, 65536, symbols);
      for (int c = 0; c < cfg.nsc; c++)
        if (symbols[c] < 0) begin
          osd_log::fail($sformatf("dark_return: context %0d not in TRACK within 65536 symbols", c));
          return;
        end
      wait_cycles(sf_cycles());
      spell_end = vif.cycle + longint'(spell_sfs) * sf_cycles();
      stop_at   = spell_end + symbol_cycles(32768) + 2 * sf_cycles();

      if (variant != 0) begin
        // noise beats for the spell, which must take the leaf out of TRACK
        osd_log::note($sformatf(
                      "dark_return: context %0d on noise for %0d superframes", dark, spell_sfs));
        lane_noise(dark, 1'b1);
        while (vif.cycle < spell_end) begin
          sample_state(dark);
          if (seen_state[dark] != LOCK_TRACK) left_track = 1'b1;
        end
        if (!left_track)
          osd_log::fail($sformatf("dark_return: context %0d stayed in TRACK on noise", dark));
        $display("dark_return: context %0d is %s at the end of the outage", dark,
                 seen_state[dark].name());

        // back at the other sampling offset, timed from its first beat
        drv.play(dark, $sformatf("%s/%s.sc%0d.stim", cfg.case_dir, back, dark));
        start_beats[dark] = drv.beats[dark];
        wait_track(4'(1 << dark), '0, start_beats, 32768, symbols);
        if (symbols[dark] < 0)
          osd_log::fail($sformatf("dark_return: context %0d not in TRACK again", dark));
        else begin
          $display("ACQ context %0d: TRACK after %0d symbols from its return, target 32768, %s",
                   dark, symbols[dark], symbols[dark] <= 32768 ? "met" : "MISSED");
          if (symbols[dark] > 32768)
            osd_log::fail($sformatf("dark_return: context %0d reacquisition target missed", dark));
        end
      end

      // the neighbours kept TRACK and sent superframes
      wait_until(stop_at);
      for (int c = 0; c < cfg.nsc; c++) begin
        if (!others[c]) continue;
        sample_state(c);
        if (seen_state[c] != LOCK_TRACK)
          osd_log::fail($sformatf(
                        "dark_return: context %0d left TRACK (%s)", c, seen_state[c].name()));
        if (sb.llr_sfs[c] == 0)
          osd_log::fail($sformatf("dark_return: context %0d sent no whole superframe", c));
      end
    endtask

    // -------------------------------------------------------------------------
    // llr_vs_model
    // -------------------------------------------------------------------------
    task test_llr_vs_model();
      int    sfs = 4;
      string known_track = "";
      void'($value$plusargs("sfs=%d", sfs));
      void'($value$plusargs("known_track=%s", known_track));
      enable_all();
      wait_cycles(longint'(sfs) * sf_cycles());
      // a context that never reaches TRACK is excused only where listed
      for (int c = 0; c < cfg.nsc; c++)
        if (!listed(known_track, c)) begin
          if (sb.model_llr_checked[c] == 0)
            osd_log::fail($sformatf("context %0d: no LLR beat compared with the model", c));
        end else if (sb.model_llr_checked[c] == 0) begin
          $display("LLR KNOWN context %0d: no superframe sent, excused by the known-issues list", c);
        end else begin
          $display("LLR EXEMPTION NOT NEEDED context %0d: superframes sent", c);
        end
      if (sb.uncovered() != 0)
        osd_log::fail($sformatf("%0d stream beats not compared with the model", sb.uncovered()));
    endtask

    // -------------------------------------------------------------------------
    // backoff: a leaf that never converges, a leaf that goes dark
    // -------------------------------------------------------------------------
    task test_backoff();
      int              noisy = cfg.nsc - 1;
      int              dark = 0;
      int              base = 2;
      int              limit = 3;
      int              backoffs;
      int              window = 8;
      int              done = 0;
      int              lock_count, lol_count, attempts, failures;
      bit        [3:0] good = '0;
      longint unsigned start_beats[4];
      longint          symbols[4];
      longint unsigned stop;
      longint unsigned sts_seen;
      bit              sts_backoff = 1'b0;
      bit        [31:0] v;
      void'($value$plusargs("noise_ctx=%d", noisy));
      void'($value$plusargs("dark_ctx=%d", dark));
      backoffs = limit + 2;
      if (noisy == dark || noisy >= cfg.nsc || dark >= cfg.nsc)
        $fatal(1, "backoff: needs two contexts, noise %0d dark %0d", noisy, dark);

      // every context on, one of them on noise
      apb.write(osd_regmap::BACKOFF, 32'(base) | (32'(limit) << 8));
      apb.write(osd_regmap::ctx(noisy, osd_regmap::INT_ENABLE), 32'h4);
      lane_noise(noisy, 1'b1);
      for (int c = 0; c < cfg.nsc; c++) good[c] = (c != noisy);
      enable_set(4'((1 << cfg.nsc) - 1), start_beats);
      wait_track(good, 4'(1 << noisy), start_beats, 65536, symbols);
      for (int c = 0; c < cfg.nsc; c++) begin
        if (!good[c]) continue;
        if (symbols[c] < 0) osd_log::fail($sformatf("backoff: context %0d not in TRACK within 65536 symbols", c));
        else $display("ACQ context %0d: TRACK after %0d symbols beside a noise leaf, target 65536", c,
                      symbols[c]);
      end
      if (seen_state[noisy] == LOCK_TRACK) osd_log::fail("backoff: the noise context reached TRACK");

      // shorter attempts from here on, then count the backoff periods
      apb.write(osd_regmap::ACQ_WINDOW, 32'(window));
      stop = vif.cycle + round_cycles() * longint'(backoffs * (window + (base << limit) + 4) + 64);
      sts_seen = sb.sts_beats[noisy];
      while (done < backoffs && vif.cycle < stop) begin
        osd_lock_e was = seen_state[noisy];
        sample_state(noisy);
        if (sb.sts_beats[noisy] != sts_seen) begin
          sts_seen = sb.sts_beats[noisy];
          if (sb.prev_sts[noisy].state == LOCK_BACKOFF) sts_backoff = 1'b1;
          if (sb.prev_sts[noisy].state == LOCK_TRACK || sb.prev_sts[noisy].lock_count != 0)
            osd_log::fail("backoff: the noise context reports TRACK in its status");
        end
        if (was == LOCK_BACKOFF && seen_state[noisy] != LOCK_BACKOFF) done++;
      end

      // every BACKOFF period: base << min(n, limit) rounds, ended at a round tick
      begin
        int n = 0;
        longint unsigned enter_lo = 0, enter_hi = 0;
        foreach (moves[noisy][i]) begin
          osd_move_t m = moves[noisy][i];
          if (m.to == LOCK_TRACK) osd_log::fail("backoff: the noise context reached TRACK");
          if (m.to == LOCK_BACKOFF) begin
            n++;
            enter_lo = m.lo;
            enter_hi = m.hi;
          end else if (m.from == LOCK_BACKOFF) begin
            int              k = (n < limit) ? n : limit;
            longint unsigned rounds = longint'(base << k);
            longint unsigned exp_lo = tick_from(enter_lo) + (rounds - 1) * round_cycles() + 1;
            longint unsigned exp_hi = tick_from(enter_hi) + (rounds - 1) * round_cycles() + 1;
            bit              ok = m.lo <= exp_hi && m.hi >= exp_lo && m.to == LOCK_CMA;
            $display("BACKOFF %0d: k %0d, %0d rounds, entered in cycles %0d..%0d, left to %s in %0d..%0d, expected %0d..%0d, %s",
                     n, k, rounds, enter_lo, enter_hi, m.to.name(), m.lo, m.hi, exp_lo, exp_hi,
                     ok ? "ok" : "WRONG");
            if (!ok) osd_log::fail($sformatf("backoff: period %0d does not last %0d rounds", n, rounds));
          end
        end
        if (done < backoffs)
          osd_log::fail($sformatf("backoff: %0d of %0d backoff periods seen", done, backoffs));
        read_counts(noisy, lock_count, lol_count, attempts, failures);
        $display("BACKOFF context %0d: %0d attempts, %0d failures, %0d entries seen", noisy, attempts,
                 failures, n);
        if (failures < n || failures > n + 1 || attempts < failures)
          osd_log::fail($sformatf("backoff: failures %0d against %0d entries seen", failures, n));
        if (!sts_backoff) osd_log::fail("backoff: no status record in BACKOFF");
        apb.read(osd_regmap::ctx(noisy, osd_regmap::INT_STATUS), v);
        if (!v[2]) osd_log::fail("backoff: entered-BACKOFF interrupt cause not set");
        if (!vif.irq) osd_log::fail("backoff: irq low with the BACKOFF cause enabled and pending");
      end

      // the others kept TRACK throughout
      for (int c = 0; c < cfg.nsc; c++) begin
        if (!good[c]) continue;
        sample_state(c);
        read_counts(c, lock_count, lol_count, attempts, failures);
        if (seen_state[c] != LOCK_TRACK || lock_count != 1 || lol_count != 0)
          osd_log::fail($sformatf("backoff: context %0d %s, lock_count %0d, lol_count %0d", c,
                                  seen_state[c].name(), lock_count, lol_count));
      end

      // dark leaf: watchdog, loss of lock, then back and acquired again
      apb.write(osd_regmap::ACQ_WINDOW, 32'(cfg.acq_window_reset()));
      drv.mute[dark] = 1'b1;
      wait_cycles(3 * 4096);
      read_counts(dark, lock_count, lol_count, attempts, failures);
      sample_state(dark);
      if (lol_count != 1 || seen_state[dark] == LOCK_TRACK)
        osd_log::fail($sformatf("backoff: dark context %0d in %s with lol_count %0d", dark,
                                seen_state[dark].name(), lol_count));
      if (sb.prev_sts[dark].err_flags[1] == 1'b0 && sb.cut_sfs[dark] == 0)
        osd_log::fail("backoff: dark context shows neither the watchdog flag nor a closing beat");
      drv.mute[dark] = 1'b0;
      start_beats[dark] = drv.beats[dark];
      wait_track(4'(1 << dark), '0, start_beats, 65536, symbols);
      if (symbols[dark] < 0) osd_log::fail($sformatf("backoff: context %0d did not come back", dark));
      else $display("ACQ context %0d: TRACK again after %0d symbols back from dark", dark, symbols[dark]);
    endtask

    // -------------------------------------------------------------------------
    // corner: one modulation change, one soft reset, two tracking
    // -------------------------------------------------------------------------
    // Context 0 plays a leaf that turns to 16QAM at superframe 5 of its
    // stream (case mod_change), and the new modulation is applied at that
    // boundary while context 1 is reset and contexts 2 and 3 track.
    task test_corner();
      int              changing = 0;
      int              resetting = 1;
      int              lock_count[4], lol_count[4], attempts[4], failures[4];
      longint unsigned llr_sfs[4];
      longint unsigned cut_sfs[4];
      longint unsigned start_beats[4];
      longint          symbols[4];
      longint unsigned change_symbol = 5 * 8192;
      longint unsigned sts_seen;
      bit              restarted = 1'b0;
      bit [3:0]        all = 4'((1 << cfg.nsc) - 1);
      if (cfg.nsc < 4) $fatal(1, "corner: needs four contexts");

      enable_set(all, start_beats);
      wait_track(all, '0, start_beats, 65536, symbols);
      for (int c = 0; c < cfg.nsc; c++)
        if (symbols[c] < 0) begin
          osd_log::fail($sformatf("corner: context %0d not in TRACK within 65536 symbols", c));
          return;
        end
      if (symbols_since(changing, 0) + 4096 > change_symbol) begin
        osd_log::fail($sformatf("corner: context %0d tracked after symbol %0d, too late for the change",
                                changing, symbols_since(changing, 0)));
        return;
      end
      for (int c = 0; c < cfg.nsc; c++) begin
        read_counts(c, lock_count[c], lol_count[c], attempts[c], failures[c]);
        llr_sfs[c] = sb.llr_sfs[c];
        cut_sfs[c] = sb.cut_sfs[c];
      end

      // both writes half a superframe before the leaf changes
      while (symbols_since(changing, 0) < change_symbol - 4096) @(negedge vif.clk);
      osd_log::note($sformatf("corner: 16QAM for context %0d, soft reset of context %0d", changing,
                              resetting));
      control(changing, 1'b1, 1'b1);
      control(resetting, 1'b1, mod16_of(resetting), 1'b1);
      sts_seen = sb.sts_beats[resetting];
      wait_free(changing);
      wait_free(resetting);
      begin
        longint unsigned limit = vif.cycle + 2 * sf_cycles();
        do sample_state(resetting); while (seen_state[resetting] == LOCK_TRACK && vif.cycle < limit);
      end
      start_beats[resetting] = drv.beats[resetting];

      // the reset context starts again at sf_count 1 and acquires alone
      wait_track(4'(1 << resetting), '0, start_beats, 32768, symbols);
      if (symbols[resetting] < 0)
        osd_log::fail($sformatf("corner: context %0d not back in TRACK within 32768 symbols", resetting));
      else
        $display("ACQ context %0d: TRACK again after %0d symbols from its soft reset", resetting,
                 symbols[resetting]);
      wait_cycles(2 * sf_cycles());

      for (int c = 0; c < cfg.nsc; c++) begin
        int lc, lol, att, fail;
        sample_state(c);
        read_counts(c, lc, lol, att, fail);
        $display("CORNER context %0d: %s, lock_count %0d, lol_count %0d, %0d superframes sent, %0d cut, mod16 %0d, SNR %0d/256 dB",
                 c, seen_state[c].name(), lc, lol, sb.llr_sfs[c] - llr_sfs[c],
                 sb.cut_sfs[c] - cut_sfs[c], sb.prev_sts[c].mod16, $signed(sb.prev_sts[c].snr));
        if (seen_state[c] != LOCK_TRACK)
          osd_log::fail($sformatf("corner: context %0d ends in %s", c, seen_state[c].name()));
        if (sb.cut_sfs[c] != cut_sfs[c])
          osd_log::fail($sformatf("corner: context %0d closed a superframe early", c));
        if (c == resetting) begin
          if (lc != 1 || lol != 0 || att != 1)
            osd_log::fail($sformatf("corner: reset context counts %0d/%0d/%0d, expected 1/0/1", lc,
                                    lol, att));
        end else if (lc != lock_count[c] || lol != lol_count[c]) begin
          osd_log::fail($sformatf("corner: context %0d lost lock", c));
        end
        if (c != resetting && sb.llr_sfs[c] - llr_sfs[c] < 3)
          osd_log::fail($sformatf("corner: context %0d sent %0d superframes", c,
                                  sb.llr_sfs[c] - llr_sfs[c]));
      end
      if (!sb.sf_sent_mod16[changing] || !sb.prev_sts[changing].mod16)
        osd_log::fail($sformatf("corner: context %0d does not send 16QAM", changing));
      if (sb.uncovered() != 0)
        osd_log::fail($sformatf("corner: %0d stream beats not compared with the model", sb.uncovered()));
      for (int c = 0; c < cfg.nsc; c++)
        if (sb.model_llr_checked[c] == 0 || sb.model_sts_checked[c] == 0)
          osd_log::fail($sformatf("corner: no stream beat of context %0d compared with the model", c));
    endtask

    // -------------------------------------------------------------------------
    // resets: soft reset of every context in traffic, reset during a transfer
    // -------------------------------------------------------------------------
    // rst_n asserted in an APB access phase with traffic running: the
    // transfer is held and completes at R + 1 against the reset values
    task reset_in_transfer();
      apb.write(osd_regmap::BACKOFF, 32'h0000_0301);
      @(negedge vif.clk);
      apb_vif.psel    = 1'b1;
      apb_vif.penable = 1'b0;
      apb_vif.pwrite  = 1'b0;
      apb_vif.paddr   = osd_regmap::BACKOFF;
      @(negedge vif.clk);
      apb_vif.penable = 1'b1;
      #(rng.range(1, CLK_PERIOD / 2 - 1));
      vif.rst_n = 1'b0;
      sb.reset();
      #1;
      if (apb_vif.pready) osd_log::fail("resets: PREADY high after rst_n fell");
      wait_cycles(longint'(rng.range(2, 12)));
      check_quiet("resets: in reset");
      @(posedge vif.clk);
      #(rng.range(1, CLK_PERIOD - 1));
      vif.rst_n = 1'b1;
      @(posedge vif.clk);
      @(negedge vif.clk);
      edge_r = vif.cycle + 1;
      if (apb_vif.pready) osd_log::fail("resets: PREADY high before edge R");
      @(negedge vif.clk);
      if (!apb_vif.pready || apb_vif.pslverr || apb_vif.prdata != 32'h0000_0604)
        osd_log::fail($sformatf("resets: held read of BACKOFF at R + 1: PREADY %0d PSLVERR %0d data %h",
                                apb_vif.pready, apb_vif.pslverr, apb_vif.prdata));
      @(negedge vif.clk);
      apb.idle();
      check_reset_values();
    endtask

    // A context that has just entered TRACK may not yet send, and its soft
    // reset then clears at once with no TLAST to time the clear by.
    task wait_sending(int c);
      longint unsigned limit = vif.cycle + 2 * sf_cycles();
      while (!sb.in_sf[c] && vif.cycle < limit) @(negedge vif.clk);
      if (!sb.in_sf[c]) osd_log::fail($sformatf("resets: context %0d sends no superframe", c));
    endtask

    // The clear of a tracking context follows the TLAST of its open
    // superframe by one cycle. A read of STATE has its access phase, and
    // the lane a valid beat, in the first cycle after the clear.
    task reset_first_cycle(int c);
      bit              [31:0] rdata;
      bit                     err;
      int unsigned            waits;
      longint unsigned        tlast;
      longint unsigned        limit = vif.cycle + 2 * sf_cycles();
      do @(negedge vif.clk); while (!(vif.llr_tvalid[c] && vif.llr_tlast[c]) && vif.cycle < limit);
      if (!(vif.llr_tvalid[c] && vif.llr_tlast[c])) begin
        osd_log::fail($sformatf("resets: no TLAST on context %0d after its soft reset", c));
        return;
      end
      tlast = vif.cycle;
      fork
        begin
          automatic int lane = c;
          automatic longint unsigned at = tlast + 2;
          wait_until(at);
          #1;
          if (!vif.in_valid[lane])
            osd_log::fail($sformatf("resets: no input beat on lane %0d in cycle %0d", lane, at));
          @(negedge vif.clk);
          #1;
          drv.dense[lane] = 1'b0;
        end
      join_none
      @(negedge vif.clk);
      drv.dense[c] = 1'b1;
      apb.access(1'b0, osd_regmap::ctx(c, osd_regmap::STATE), 32'h0, rdata, err, 1'b1, waits);
      if (vif.cycle - 1 != tlast + 2) $fatal(1, "resets: transfer timing");
      $display("RESET context %0d: TLAST in cycle %0d, STATE read in cycle %0d gives %0d, %0d wait states",
               c, tlast, tlast + 2, rdata[2:0], waits);
      if (err || waits != 0 || osd_lock_e'(rdata[2:0]) != LOCK_CMA)
        osd_log::fail($sformatf(
                      "resets: context %0d reads state %0d (PSLVERR %0d, %0d waits) in the first cycle after its clear",
                      c, rdata[2:0], err, waits));
    endtask

    task test_resets();
      bit        [3:0] all = 4'((1 << cfg.nsc) - 1);
      longint unsigned start_beats[4];
      longint          symbols[4];
      int              watchdog = 1024;
      bit        [31:0] rdata;
      bit              err;
      int unsigned     waits;
      longint unsigned w;

      enable_set(all, start_beats);
      wait_cycles(sf_cycles());
      reset_in_transfer();

      apb.write(osd_regmap::WATCHDOG, 32'(watchdog));
      enable_set(all, start_beats);
      wait_track(all, '0, start_beats, 65536, symbols);
      for (int c = 0; c < cfg.nsc; c++)
        if (symbols[c] < 0) osd_log::fail($sformatf("resets: context %0d not in TRACK", c));

      for (int c = 0; c < cfg.nsc; c++) begin
        int              lc [4], lol [4], att [4], fail [4];
        longint unsigned cut_before;
        longint unsigned sts_seen;
        longint unsigned limit;

        // the context reset before this one acquires again first
        if (c > 0) begin
          start_beats[c-1] = drv.beats[c-1];
          wait_track(4'(1 << (c - 1)), '0, start_beats, 65536, symbols);
          if (symbols[c-1] < 0) osd_log::fail($sformatf("resets: context %0d not back in TRACK", c - 1));
        end
        cut_before = sb.cut_sfs[c];
        for (int o = 0; o < cfg.nsc; o++) read_counts(o, lc[o], lol[o], att[o], fail[o]);

        // tracking context: cleared when its open superframe ends, never cut
        wait_sending(c);
        control(c, 1'b1, mod16_of(c), 1'b1);
        wait_free(c);
        reset_first_cycle(c);
        limit = vif.cycle + 2 * sf_cycles();
        do sample_state(c); while (seen_state[c] == LOCK_TRACK && vif.cycle < limit);

        // a read can meet the one OFF cycle of the clear
        if (seen_state[c] == LOCK_OFF) sample_state(c);
        sts_seen = sb.sts_beats[c];
        begin
          int lc1, lol1, att1, fail1;
          read_counts(c, lc1, lol1, att1, fail1);
          if (seen_state[c] != LOCK_CMA || lc1 != 0 || lol1 != 0 || att1 != 1 || fail1 != 0)
            osd_log::fail($sformatf(
                          "resets: context %0d after soft reset %s, counts %0d/%0d/%0d/%0d",
                          c, seen_state[c].name(), lc1, lol1, att1, fail1));
        end
        if (sb.cut_sfs[c] != cut_before)
          osd_log::fail($sformatf("resets: soft reset of context %0d cut its superframe", c));
        limit = vif.cycle + 2 * sf_cycles();
        while (sb.sts_beats[c] == sts_seen && vif.cycle < limit) @(negedge vif.clk);
        if (sb.sts_beats[c] == sts_seen || sb.prev_sts[c].sf_count != 1)
          osd_log::fail($sformatf("resets: context %0d first status after soft reset has sf_count %0d",
                                  c, sb.prev_sts[c].sf_count));

        // dark context: the copy follows the APPLY write by one cycle
        drv.mute[c] = 1'b1;
        wait_cycles(longint'(watchdog) + 2 * 256);
        apb.write(osd_regmap::ctx(c, osd_regmap::CTRL), {29'h0, 1'b1, mod16_of(c), 1'b1});
        apb.access(1'b1, osd_regmap::ctx(c, osd_regmap::APPLY), 32'h1, rdata, err, 1'b0, waits);
        w = vif.cycle - 1;

        // write in the reset_req cycle lands, read in the first cycle after the clear
        apb.access(1'b1, osd_regmap::ctx(c, osd_regmap::CPR), 32'h0004_0321, rdata, err, 1'b1,
                   waits);
        if (vif.cycle - 1 != w + 2) $fatal(1, "resets: transfer timing");
        if (err) osd_log::fail("resets: write in the reset_req cycle refused");
        apb.access(1'b0, osd_regmap::ctx(c, osd_regmap::STATE), 32'h0, rdata, err, 1'b1, waits);
        if (osd_lock_e'(rdata[2:0]) != LOCK_CMA)
          osd_log::fail($sformatf("resets: context %0d reads state %0d in the cycle after its clear", c,
                                  osd_lock_e'(rdata[2:0])));
        check_reg(osd_regmap::ctx(c, osd_regmap::CPR), 32'h0004_0321, "CPR written in the reset_req cycle");
        check_reg(osd_regmap::ctx(c, osd_regmap::CTRL), {30'h0, mod16_of(c), 1'b1}, "CTRL after the copy");
        apb.write(osd_regmap::ctx(c, osd_regmap::CPR), 32'h0004_0320);

        // OFF in the clear cycle, CMA after it, with a beat in that first cycle
        wait_cycles(longint'(watchdog) + 2 * 256);
        lane_noise(c, 1'b1);
        apb.write(osd_regmap::ctx(c, osd_regmap::CTRL), {29'h0, 1'b1, mod16_of(c), 1'b1});
        apb.access(1'b1, osd_regmap::ctx(c, osd_regmap::APPLY), 32'h1, rdata, err, 1'b0, waits);
        w = vif.cycle - 1;
        fork
          begin
            automatic int lane = c;
            automatic longint unsigned at = w + 4;
            int saved = cfg.valid_permille;
            cfg.valid_permille = 1000;
            wait_until(at - 1);
            #1;
            drv.mute[lane] = 1'b0;
            wait_until(at + 1);
            cfg.valid_permille = saved;
          end
        join_none
        @(negedge vif.clk);
        apb.access(1'b0, osd_regmap::ctx(c, osd_regmap::STATE), 32'h0, rdata, err, 1'b1, waits);
        if (vif.cycle - 1 != w + 3) $fatal(1, "resets: transfer timing");
        if (osd_lock_e'(rdata[2:0]) != LOCK_OFF)
          osd_log::fail($sformatf("resets: context %0d reads state %0d in its clear cycle", c,
                                  osd_lock_e'(rdata[2:0])));
        apb.access(1'b0, osd_regmap::ctx(c, osd_regmap::STATE), 32'h0, rdata, err, 1'b1, waits);
        if (osd_lock_e'(rdata[2:0]) != LOCK_CMA)
          osd_log::fail($sformatf("resets: context %0d reads state %0d after its clear", c,
                                  osd_lock_e'(rdata[2:0])));
        wait_cycles(16);
        lane_noise(c, 1'b0);

        // no other context moved
        for (int o = 0; o < cfg.nsc; o++) begin
          int lc1, lol1, att1, fail1;
          if (o == c) continue;
          sample_state(o);
          read_counts(o, lc1, lol1, att1, fail1);
          if (seen_state[o] != LOCK_TRACK || lc1 != lc[o] || lol1 != lol[o] || att1 != att[o])
            osd_log::fail($sformatf("resets: context %0d moved during the reset of context %0d", o, c));
        end
      end

    endtask

    // -------------------------------------------------------------------------
    // sync_thresh: the header-search threshold decides frame sync
    // -------------------------------------------------------------------------
    task test_sync_thresh();
      int              blocked = 0;
      int              lock_count, lol_count, attempts, failures;
      bit        [3:0] all = 4'((1 << cfg.nsc) - 1);
      bit              framed_seen = 1'b0;
      bit              sync_seen = 1'b0;
      longint unsigned start_beats[4];
      longint          symbols[4];
      longint unsigned limit;
      void'($value$plusargs("blocked_ctx=%d", blocked));

      for (int c = 0; c < cfg.nsc; c++)
        check_reg(osd_regmap::ctx(c, osd_regmap::SYNC_THRESH), 48, $sformatf("context %0d SYNC_THRESH", c));

      // 65 of 64 can never pass; the other contexts keep 48
      apb.write(osd_regmap::ctx(blocked, osd_regmap::SYNC_THRESH), 65);
      check_reg(osd_regmap::ctx(blocked, osd_regmap::SYNC_THRESH), 65, "SYNC_THRESH shadow");
      enable_set(all, start_beats);
      wait_track(all & ~4'(1 << blocked), 4'(1 << blocked), start_beats, 65536, symbols);
      for (int c = 0; c < cfg.nsc; c++)
        if (c != blocked && symbols[c] < 0)
          osd_log::fail($sformatf("sync_thresh: context %0d at 48 not in TRACK within 65536 symbols", c));

      // the blocked context searches in SYNC and fails without frame lock
      limit = vif.cycle + symbol_cycles(4 * 8192);
      do begin
        sample_state(blocked);
        framed_seen |= seen_framed[blocked];
        sync_seen |= seen_state[blocked] == LOCK_SYNC;
        read_counts(blocked, lock_count, lol_count, attempts, failures);
      end while ((failures == 0 || !sync_seen) && vif.cycle < limit);
      foreach (moves[blocked][i]) begin
        if (moves[blocked][i].from == LOCK_SYNC) sync_seen = 1'b1;
        if (moves[blocked][i].to == LOCK_TRACK) framed_seen = 1'b1;
      end
      $display("SYNC_THRESH 65: context %0d %s, SYNC seen %0d, framed seen %0d, %0d failures",
               blocked, seen_state[blocked].name(), sync_seen, framed_seen, failures);
      if (framed_seen || lock_count != 0)
        osd_log::fail("sync_thresh: frame sync found with a threshold of 65");
      if (!sync_seen || failures == 0)
        osd_log::fail("sync_thresh: the blocked context did not search and fail in SYNC");

      // back to 48: frame sync and TRACK
      wait_free(blocked);
      apb.write(osd_regmap::ctx(blocked, osd_regmap::SYNC_THRESH), 48);
      apb.write(osd_regmap::ctx(blocked, osd_regmap::APPLY), 32'h1);
      reacquire(blocked, "sync_thresh", "SYNC_THRESH 48");
    endtask

    // -------------------------------------------------------------------------
    // foe_fail: a failed frequency estimate enters BACKOFF
    // -------------------------------------------------------------------------
    task test_foe_fail();
      int              blocked = 0;
      int              lock_count, lol_count, attempts, failures;
      bit              foe_backoff = 1'b0;
      longint unsigned start_beats[4];
      longint          symbols[4];
      longint unsigned limit;
      void'($value$plusargs("blocked_ctx=%d", blocked));

      // no peak reaches a ratio of 256 over the mean of the bins with noise
      apb.write(osd_regmap::FOE_THRESH, 32'hffff);
      check_reg(osd_regmap::FOE_THRESH, 32'hffff, "FOE_THRESH");
      enable_set(4'(1 << blocked), start_beats);
      limit = vif.cycle + symbol_cycles(4 * 8192);
      do begin
        sample_state(blocked);
        foreach (moves[blocked][i])
          if (moves[blocked][i].from == LOCK_FOE && moves[blocked][i].to == LOCK_BACKOFF)
            foe_backoff = 1'b1;
      end while (!foe_backoff && vif.cycle < limit);
      read_counts(blocked, lock_count, lol_count, attempts, failures);
      $display("FOE_THRESH 0xffff: context %0d %s, FOE to BACKOFF seen %0d, %0d attempts, %0d failures",
               blocked, seen_state[blocked].name(), foe_backoff, attempts, failures);
      foreach (moves[blocked][i])
        if (moves[blocked][i].to == LOCK_SYNC || moves[blocked][i].to == LOCK_TRACK)
          osd_log::fail("foe_fail: the context left FOE for SYNC with every estimate failing");
      if (!foe_backoff || failures == 0 || lock_count != 0)
        osd_log::fail("foe_fail: no failed estimate followed by BACKOFF");

      // the reset threshold: the next attempt acquires
      apb.write(osd_regmap::FOE_THRESH, 32'h0800);
      reacquire(blocked, "foe_fail", "FOE_THRESH 0x0800");
    endtask

    // -------------------------------------------------------------------------
    // lol_irq: the loss-of-lock interrupt, also with lol_count saturated
    // -------------------------------------------------------------------------
    task lose_lock(int c, int losses);
      bit              [31:0] v;
      int                     lock_count, lol_count, attempts, failures;
      longint unsigned        limit;
      drv.mute[c] = 1'b1;
      limit = vif.cycle + 4 * 4096;
      do sample_state(c); while (seen_state[c] == LOCK_TRACK && vif.cycle < limit);
      if (seen_state[c] == LOCK_TRACK) begin
        osd_log::fail($sformatf("lol_irq: context %0d kept TRACK through an outage", c));
        return;
      end
      apb.read(osd_regmap::ctx(c, osd_regmap::INT_STATUS), v);
      read_counts(c, lock_count, lol_count, attempts, failures);
      $display("LOL %0d: context %0d %s, INT_STATUS %02h, lol_count %0d, irq %0d", losses, c,
               seen_state[c].name(), v[5:0], lol_count, vif.irq);
      if (!v[1]) osd_log::fail($sformatf("lol_irq: loss %0d did not set the loss-of-lock cause", losses));
      if (!vif.irq) osd_log::fail($sformatf("lol_irq: irq low after loss %0d", losses));
      if (!force_lol_saturated && lol_count != losses)
        osd_log::fail($sformatf("lol_irq: lol_count %0d after %0d losses", lol_count, losses));
      if (force_lol_saturated && lol_count != 16'hffff)
        osd_log::fail($sformatf("lol_irq: lol_count %0d with the counter held saturated", lol_count));

      // W1C, irq falls two cycles later
      apb.write(osd_regmap::ctx(c, osd_regmap::INT_STATUS), 32'h3f);
      wait_cycles(2);
      apb.read(osd_regmap::ctx(c, osd_regmap::INT_STATUS), v);
      if (v[1] || vif.irq)
        osd_log::fail($sformatf("lol_irq: INT_STATUS %02h, irq %0d after W1C", v[5:0], vif.irq));
      drv.mute[c] = 1'b0;
    endtask

    task test_lol_irq();
      int              c = 0;
      int              losses = 3;
      bit        [31:0] v;
      longint unsigned start_beats[4];
      longint          symbols[4];
      void'($value$plusargs("losses=%d", losses));
      apb.write(osd_regmap::WATCHDOG, 512);
      apb.write(osd_regmap::ctx(c, osd_regmap::INT_ENABLE), 32'h13);
      enable_set(4'b0001, start_beats);
      for (int n = 1; n <= losses + 1; n++) begin
        wait_track(4'b0001, '0, start_beats, 65536, symbols);
        if (symbols[c] < 0) begin
          osd_log::fail($sformatf("lol_irq: context %0d not in TRACK before loss %0d", c, n));
          return;
        end
        apb.read(osd_regmap::ctx(c, osd_regmap::INT_STATUS), v);
        if (!v[0] || !vif.irq)
          osd_log::fail($sformatf("lol_irq: entered-TRACK cause %0d, irq %0d", v[0], vif.irq));

        // the last loss is taken with lol_count held at 65535
        if (n == losses + 1) begin
          force_lol_saturated = 1'b1;
          wait_cycles(4);
          apb.read(osd_regmap::ctx(c, osd_regmap::LOCK_COUNT), v);
          if (v[31:16] != 16'hffff)
            osd_log::fail($sformatf("lol_irq: lol_count reads %0d, not held at 65535", v[31:16]));
        end
        lose_lock(c, n);
        start_beats[c] = drv.beats[c];
      end
    endtask

    // every context enabled at once and in TRACK within the four-at-once target
    task enable_and_track(string test, output bit ok);
      longint unsigned start_beats[4];
      longint          symbols[4];
      enable_set(4'((1 << cfg.nsc) - 1), start_beats);
      wait_track(4'((1 << cfg.nsc) - 1), '0, start_beats, 65536, symbols);
      ok = 1'b1;
      for (int o = 0; o < cfg.nsc; o++)
        if (symbols[o] < 0) begin
          osd_log::fail($sformatf("%s: context %0d not in TRACK", test, o));
          ok = 1'b0;
        end
    endtask

    // -------------------------------------------------------------------------
    // buf_error: elastic-buffer underflow and overflow on one lane
    // -------------------------------------------------------------------------
    // The lane's case has a sample clock below the symbol clock, so the
    // timing loop now and then takes one sample fewer than a beat brings.
    // With the beats back to back the buffer then fills until it overflows.
    // Run with +iso_variant=0 the lane is left alone, and that run writes
    // the reference streams of context +iso_ctx.
    longint unsigned buf_sts_seen;
    int              buf_flagged;

    // status records of the lane since the last call: the buffer flag is
    // counted, and the watchdog must never show
    function void buf_status(int c);
      if (sb.sts_beats[c] == buf_sts_seen) return;
      buf_sts_seen = sb.sts_beats[c];
      if (sb.prev_sts[c].err_flags[0]) buf_flagged++;
      if (sb.prev_sts[c].err_flags[1])
        osd_log::fail($sformatf("buf_error: context %0d reports a watchdog expiry", c));
    endfunction

    // a starved lane waits for its samples: no flag, no loss of lock
    task buf_underflow(int c, int lock_count, int lol_count);
      int        lc, lol, att, fail;
      bit [31:0] v;
      drv.pace[c] = 1000;
      wait_cycles(3000);
      drv.pace[c] = 3;
      wait_cycles(3 * sf_cycles());
      drv.pace[c] = 1;
      buf_status(c);
      sample_state(c);
      read_counts(c, lc, lol, att, fail);
      apb.read(osd_regmap::ctx(c, osd_regmap::INT_STATUS), v);
      $display("UNDERFLOW context %0d: %s, lock_count %0d, lol_count %0d, INT_STATUS %02h, %0d flagged records",
               c, seen_state[c].name(), lc, lol, v[5:0], buf_flagged);
      if (seen_state[c] != LOCK_TRACK || lc != lock_count || lol != lol_count)
        osd_log::fail($sformatf("buf_error: context %0d lost lock while starved", c));
      if (v[1] || v[3] || v[4] || buf_flagged != 0)
        osd_log::fail($sformatf("buf_error: context %0d flags an error while starved", c));
    endtask

    // beats back to back until the buffer-error cause, then the flag, the
    // loss of lock and the return to TRACK
    task buf_overflow(int c, int lock_count, int lol_count, int attempts);
      int              lc, lol, att, fail;
      bit       [31:0] v;
      longint unsigned start = vif.cycle;
      longint unsigned start_beats[4];
      longint          symbols[4];
      longint unsigned limit = vif.cycle + 16 * sf_cycles();
      longint unsigned cut_before = sb.cut_sfs[c];
      drv.dense[c] = 1'b1;
      do begin
        apb.read(osd_regmap::ctx(c, osd_regmap::INT_STATUS), v);
        buf_status(c);
      end while (!v[3] && vif.cycle < limit);
      drv.dense[c] = 1'b0;
      if (!v[3]) begin
        osd_log::fail($sformatf("buf_error: no buffer error in %0d cycles of back-to-back beats",
                                vif.cycle - start));
        return;
      end
      wait_cycles(4);
      apb.read(osd_regmap::ctx(c, osd_regmap::INT_STATUS), v);
      sample_state(c);
      read_counts(c, lc, lol, att, fail);
      $display("OVERFLOW context %0d: cause after %0d cycles of back-to-back beats, %s, lock_count %0d, lol_count %0d, attempts %0d, INT_STATUS %02h, irq %0d",
               c, vif.cycle - start, seen_state[c].name(), lc, lol, att, v[5:0], vif.irq);
      if (!v[1] || !v[3] || !vif.irq)
        osd_log::fail($sformatf("buf_error: INT_STATUS %02h, irq %0d after the overflow", v[5:0],
                                vif.irq));
      if (seen_state[c] == LOCK_TRACK || lc != lock_count || lol != lol_count + 1 ||
          att != attempts + 1)
        osd_log::fail($sformatf("buf_error: the overflow did not count one loss of lock"));

      // the superframe being sent ends with a closing beat, and one record has the flag
      limit = vif.cycle + 2 * sf_cycles();
      while (buf_flagged == 0 && vif.cycle < limit) begin
        @(negedge vif.clk);
        buf_status(c);
      end
      $display("OVERFLOW context %0d: %0d status records with the buffer flag, %0d superframes cut",
               c, buf_flagged, sb.cut_sfs[c] - cut_before);
      if (buf_flagged != 1)
        osd_log::fail($sformatf("buf_error: %0d status records with the buffer flag", buf_flagged));
      if (sb.cut_sfs[c] > cut_before + 1)
        osd_log::fail("buf_error: the overflow closed more than one superframe");

      start_beats[c] = drv.beats[c];
      wait_track(4'(1 << c), '0, start_beats, 32768, symbols);
      if (symbols[c] < 0)
        osd_log::fail($sformatf("buf_error: context %0d not in TRACK again within 32768 symbols", c));
      else $display("ACQ context %0d: TRACK again after %0d symbols from the overflow", c, symbols[c]);
    endtask

    task test_buf_error();
      int              c = 0;
      int              variant = 0;
      int              sfs = 24;
      bit              ok;
      longint unsigned stop_at;
      int              lc, lol, att, fail;
      void'($value$plusargs("buf_ctx=%d", c));
      void'($value$plusargs("iso_variant=%d", variant));
      void'($value$plusargs("sfs=%d", sfs));
      enable_and_track("buf_error", ok);
      if (!ok) return;

      // both runs end at the same cycle
      stop_at = vif.cycle + longint'(sfs) * sf_cycles();
      if (variant != 0) begin
        apb.write(osd_regmap::ctx(c, osd_regmap::INT_ENABLE), 32'h1a);
        apb.write(osd_regmap::ctx(c, osd_regmap::INT_STATUS), 32'h3f);
        read_counts(c, lc, lol, att, fail);
        buf_sts_seen = sb.sts_beats[c];
        buf_flagged  = 0;
        buf_underflow(c, lc, lol);
        buf_overflow(c, lc, lol, att);
        if (vif.cycle > stop_at)
          osd_log::fail($sformatf("buf_error: the scenario ran past the end of the reference run"));
      end
      wait_until(stop_at);

      for (int o = 0; o < cfg.nsc; o++) begin
        if (o == c) continue;
        sample_state(o);
        read_counts(o, lc, lol, att, fail);
        if (seen_state[o] != LOCK_TRACK || lc != 1 || lol != 0)
          osd_log::fail($sformatf("buf_error: context %0d %s, lock_count %0d, lol_count %0d", o,
                                  seen_state[o].name(), lc, lol));
      end
      if (sb.uncovered() != 0)
        osd_log::fail($sformatf("%0d stream beats not compared with the model", sb.uncovered()));
    endtask

    // -------------------------------------------------------------------------
    // iso_mod: QPSK to 16QAM on a tracking context, its neighbours unchanged
    // -------------------------------------------------------------------------
    // Context +mod_ctx plays a leaf that turns to 16QAM at superframe 5 of
    // its stream (case mod_change), and with +iso_variant=1 the new
    // modulation is applied half a superframe before. The run without the
    // change writes the reference streams of context +iso_ctx. The chained
    // model checks that the gain-scaled levels and the 16QAM scale and
    // steps take effect with the first superframe copied after the write.
    task test_iso_mod();
      int              c = 0;
      int              variant = 0;
      int              sfs = 4;
      int              lc0, lol0, att0, fail0, lc, lol, att, fail;
      bit              ok;
      longint unsigned change_symbol = 5 * 8192;
      longint unsigned stop_at;
      longint unsigned sts_seen;
      int              qpsk_sfs = 0;
      int              qam_sfs = 0;
      bit              back = 1'b0;
      bit       [15:0] qpsk_gain = 16'h4000;
      bit       [15:0] qam_gain = 16'h4000;
      void'($value$plusargs("mod_ctx=%d", c));
      void'($value$plusargs("iso_variant=%d", variant));
      void'($value$plusargs("sfs=%d", sfs));

      enable_and_track("iso_mod", ok);
      if (!ok) return;
      if (symbols_since(c, 0) + 4096 > change_symbol) begin
        osd_log::fail($sformatf("iso_mod: context %0d tracked after symbol %0d, too late for the change",
                                c, symbols_since(c, 0)));
        return;
      end
      read_counts(c, lc0, lol0, att0, fail0);
      while (symbols_since(c, 0) < change_symbol - 4096) @(negedge vif.clk);
      stop_at = vif.cycle + longint'(sfs) * sf_cycles();

      // QPSK records, then 16QAM records from the first copied superframe on
      sts_seen = sb.sts_beats[c];
      if (variant != 0) begin
        osd_log::note($sformatf("iso_mod: 16QAM for context %0d", c));
        control(c, 1'b1, 1'b1);
      end
      while (vif.cycle < stop_at) begin
        @(negedge vif.clk);
        if (sb.sts_beats[c] == sts_seen) continue;
        sts_seen = sb.sts_beats[c];
        $display("ISO_MOD context %0d: record %0d, state %0d, mod16 %0d, gain %h, SNR %0d/256 dB",
                 c, sb.prev_sts[c].sf_count, sb.prev_sts[c].state, sb.prev_sts[c].mod16,
                 sb.prev_sts[c].gain, $signed(sb.prev_sts[c].snr));
        if (sb.prev_sts[c].mod16) begin
          if (qam_sfs == 0) qam_gain = sb.prev_sts[c].gain;
          qam_sfs++;
        end else begin
          if (qam_sfs != 0) back = 1'b1;
          qpsk_sfs++;
          qpsk_gain = sb.prev_sts[c].gain;
        end
      end

      // both runs end with the same reads, so at the same cycle
      sample_state(c);
      read_counts(c, lc, lol, att, fail);
      if (variant == 0) return;
      $display("ISO_MOD context %0d: %s, %0d QPSK and %0d 16QAM records after the write, gain %h then %h",
               c, seen_state[c].name(), qpsk_sfs, qam_sfs, qpsk_gain, qam_gain);
      if (seen_state[c] != LOCK_TRACK || lc != lc0 || lol != lol0)
        osd_log::fail($sformatf("iso_mod: context %0d lost lock at the modulation change", c));
      if (qpsk_sfs != 1 || qam_sfs < 2 || back)
        osd_log::fail($sformatf("iso_mod: %0d QPSK and %0d 16QAM records after the write, expected one QPSK record first",
                                qpsk_sfs, qam_sfs));
      // the measured gain is kept across the change, never restarted
      if (qpsk_gain == 16'h4000 || qam_gain == 16'h4000)
        osd_log::fail($sformatf("iso_mod: gain %h before and %h after the change, restarted", qpsk_gain,
                                qam_gain));
      if (!sb.sf_sent_mod16[c])
        osd_log::fail($sformatf("iso_mod: context %0d sends no 16QAM superframe", c));
      if (sb.uncovered() != 0)
        osd_log::fail($sformatf("iso_mod: %0d stream beats not compared with the model", sb.uncovered()));
    endtask

    // -------------------------------------------------------------------------
    // Receiver rules at the ports: whole superframes, miss limit, watchdog
    // -------------------------------------------------------------------------
    // Every whole superframe of context c must end in TRACK with at least
    // threshold header matches, by default the context's hdr_thresh (0
    // leaves the count unchecked).
    task watch_sent(int c, int threshold = -1);
      bit [31:0] v;
      if (threshold < 0) begin
        apb.read(osd_regmap::ctx(c, osd_regmap::LLR), v);
        threshold = int'(v[15:8]);
      end
      sb.sent_watch[c]   = 1'b1;
      sb.sent_matches[c] = threshold;
    endtask

    // enable contexts 0 and 1 and wait for both to reach TRACK
    task track_both(string test, output bit tracking);
      bit        [3:0] both = 4'b0011;
      longint unsigned start_beats[4];
      longint          symbols[4];
      tracking = 1'b1;
      enable_set(both, start_beats);
      wait_track(both, '0, start_beats, 65536, symbols);
      for (int c = 0; c < 2; c++)
        if (symbols[c] < 0) begin
          osd_log::fail($sformatf("%s: context %0d not in TRACK within 65536 symbols", test, c));
          tracking = 1'b0;
          return;
        end
    endtask

    // context c alone to TRACK from its next beat, -1 symbols if not
    task track_again(int c, string test, output longint symbols);
      longint unsigned start_beats[4];
      longint          to_track[4];
      start_beats[c] = drv.beats[c];
      wait_track(4'(1 << c), '0, start_beats, 65536, to_track);
      symbols = to_track[c];
      if (symbols < 0)
        osd_log::fail($sformatf("%s: context %0d not in TRACK within 65536 symbols", test, c));
    endtask

    // whole superframes sent by context c after a wait
    task sent_after(string test, int c, int wait_sfs, int least);
      wait_cycles(longint'(wait_sfs) * sf_cycles());
      $display("%s context %0d: %0d whole superframes, %0d cut", test.toupper(), c,
               sb.sent_whole[c], sb.cut_sfs[c]);
      if (sb.sent_whole[c] < least)
        osd_log::fail($sformatf("%s: context %0d sent %0d whole superframes", test, c,
                                sb.sent_whole[c]));
    endtask

    // a status record of context c since the last call
    longint unsigned record_seen[4];

    function bit new_record(int c);
      if (sb.sts_beats[c] == record_seen[c]) return 1'b0;
      record_seen[c] = sb.sts_beats[c];
      return 1'b1;
    endfunction

    // stream symbol of the newest input beat on a lane
    function longint unsigned stream_symbol(int c);
      return drv.beats[c] * longint'(cfg.p);
    endfunction

    // ppm_steps of a case, "symbol:ppm;..." in its metadata
    function void read_ppm_steps(int c, ref longint unsigned symbols[$]);
      string name = $sformatf("%s/%s.sc%0d.meta", cfg.case_dir, cfg.case_name, c);
      int    fd = $fopen(name, "r");
      string line;
      symbols.delete();
      if (fd == 0) $fatal(1, "cannot open %s", name);
      while ($fgets(line, fd) != 0) begin
        if (line.len() > 10 && line.substr(0, 9) == "ppm_steps ") begin
          longint unsigned value = 0;
          bit              in_symbol = 1'b1;
          for (int i = 10; i < line.len(); i++) begin
            byte ch = line.getc(i);
            if (ch == ":") begin
              symbols.push_back(value);
              in_symbol = 1'b0;
            end else if (ch == ";") begin
              value = 0;
              in_symbol = 1'b1;
            end else if (in_symbol && ch >= "0" && ch <= "9") begin
              value = value * 10 + longint'(ch - "0");
            end
          end
        end
      end
      $fclose(fd);
    endfunction

    // -------------------------------------------------------------------------
    // sent_track: a case run in full, whole superframes only in TRACK
    // -------------------------------------------------------------------------
    // With +acq_lone=<c> only context c is enabled. With +enable_line=<n>
    // its first enable write has its setup phase with stimulus line n
    // (from 0), as the chained model's C@n places it, because some faults
    // of a lone context appear only at a given enable time.
    // +sent_matches=<n> sets the header count that every whole superframe
    // needs, hdr_thresh when not given. A fade shorter than the loss-of-lock
    // rules sends its superframes whole with header misses, so such a case
    // gives 0.
    task test_sent_track();
      int       sfs = 4;
      int       lone = -1;
      int       line = -1;
      int       header_count = -1;
      string    known_header = "";
      bit [3:0] set = 4'hF;
      void'($value$plusargs("sfs=%d", sfs));
      void'($value$plusargs("known_header=%s", known_header));
      void'($value$plusargs("sent_matches=%d", header_count));
      if ($value$plusargs("acq_lone=%d", lone)) set = 4'(1 << lone);
      for (int c = 0; c < cfg.nsc; c++) sb.sent_short_known[c] = listed(known_header, c);
      if ($value$plusargs("enable_line=%d", line)) begin
        // line k is driven at the falling edge that sees cycle k + 1
        if (lone < 0 || vif.cycle > longint'(line))
          $fatal(1, "enable_line=%0d needs +acq_lone and a line after the reset, now cycle %0d",
                 line, vif.cycle);
        while (vif.cycle < longint'(line)) @(negedge vif.clk);
      end
      enable_all(set);
      for (int c = 0; c < cfg.nsc; c++) if (set[c]) watch_sent(c, header_count);
      wait_cycles(longint'(sfs) * sf_cycles());
      for (int c = 0; c < cfg.nsc; c++) begin
        if (!set[c]) continue;
        $display("SENT context %0d: %0d whole superframes, %0d cut", c, sb.sent_whole[c],
                 sb.cut_sfs[c]);
        if (sb.sent_whole[c] < 2)
          osd_log::fail($sformatf("sent_track: context %0d sent %0d whole superframes", c,
                                  sb.sent_whole[c]));
        if (sb.sent_short_known[c] && sb.sent_short[c] == 0)
          $display("SENT EXEMPTION NOT NEEDED context %0d: every whole superframe has its header count",
                   c);
      end
    endtask

    // -------------------------------------------------------------------------
    // lol_cut: no superframe sent whole after a loss of lock
    // -------------------------------------------------------------------------
    // With miss_limit 1 written while both track, context 0 loses lock on a
    // header threshold above 128 and context 1 on an SNR threshold of
    // 127 dB. The superframe that opens after the loss must not be sent.
    bit lol_end_seen[4];

    // Each loss here is counted at the end of a whole superframe, in the
    // cycle in which the sof beat after its TLAST reaches the framing stage.
    // That beat opens nothing, so the LLR stream stays silent and the next
    // record is that of the superframe not sent, at its last beat, uncut.
    task watch_lol_at_end(int c);
      longint unsigned tlast_cycle = 0;
      longint unsigned after = 0;
      longint unsigned prev_cycle = 0;
      osd_status_t     prev;
      osd_status_t     r;
      bit              have = 1'b0;
      lol_end_seen[c] = 1'b0;
      while (!lol_end_seen[c]) begin
        @(negedge vif.clk);
        if (vif.llr_tvalid[c]) begin
          if (vif.llr_tlast[c] && !vif.llr_tuser[c][cfg.p+2]) begin
            tlast_cycle = vif.cycle;
            after = 0;
          end else begin
            after++;
          end
        end
        if (!vif.sts_tvalid[c]) continue;
        r = osd_status_t'(vif.sts_tdata[c]);
        if (have && r.lol_count == prev.lol_count + 16'd1) begin
          lol_end_seen[c] = 1'b1;
          $display("LOL_CUT context %0d: loss counted at the superframe with TLAST in cycle %0d and its record in cycle %0d (state %0d, hdr_miss %0d, SNR %.2f dB), then %0d LLR beats, next record in cycle %0d (sf_count %0d, state %0d, cut %0d)",
                   c, tlast_cycle, prev_cycle, prev.state, prev.hdr_miss,
                   real'($signed(prev.snr)) / 256.0, after, vif.cycle, r.sf_count, r.state, r.cut);
          if (prev_cycle != tlast_cycle + 1 || prev.state != LOCK_TRACK)
            osd_log::fail($sformatf("lol_cut: context %0d lost lock away from a superframe end", c));
          else if (after != 0 || r.cut ||
                   vif.cycle < tlast_cycle + 1 + longint'(cfg.beats_per_sf()))
            osd_log::fail($sformatf("lol_cut: context %0d opened the superframe after the loss (%0d LLR beats, next record in cycle %0d with cut %0d)",
                                    c, after, vif.cycle, r.cut));
        end
        prev       = r;
        prev_cycle = vif.cycle;
        have       = 1'b1;
      end
    endtask

    task test_lol_cut();
      int              lc[4], lol[4], att[4], fail[4];
      longint unsigned limit;
      bit              tracking;
      if (cfg.nsc < 2) $fatal(1, "lol_cut: needs two contexts");
      watch_sent(0, 0);
      watch_sent(1);
      track_both("lol_cut", tracking);
      if (!tracking) return;
      limit = vif.cycle + 4 * sf_cycles();
      while ((sb.sent_whole[0] < 2 || sb.sent_whole[1] < 2) && vif.cycle < limit)
        @(negedge vif.clk);
      for (int c = 0; c < 2; c++) read_counts(c, lc[c], lol[c], att[c], fail[c]);
      fork
        watch_lol_at_end(0);
        watch_lol_at_end(1);
      join_none

      // miss_limit 1 with a header miss in every superframe, or low SNR
      osd_log::note("lol_cut: miss_limit 1, hdr_thresh 200 on context 0, SNR_THRESH 0x7F00 on context 1");
      apb.write(osd_regmap::ctx(0, osd_regmap::CPR), 32'h0001_0320);
      apb.write(osd_regmap::ctx(0, osd_regmap::LLR), 32'h0080_c820);
      apb.write(osd_regmap::ctx(0, osd_regmap::APPLY), 32'h1);
      apb.write(osd_regmap::ctx(1, osd_regmap::CPR), 32'h0001_0320);
      apb.write(osd_regmap::ctx(1, osd_regmap::SNR_THRESH), 32'h0000_7f00);
      apb.write(osd_regmap::ctx(1, osd_regmap::APPLY), 32'h1);

      // the loss of lock, then three superframes with the watch on
      limit = vif.cycle + 4 * sf_cycles();
      do begin
        sample_state(0);
        sample_state(1);
      end while ((seen_state[0] == LOCK_TRACK || seen_state[1] == LOCK_TRACK) && vif.cycle < limit);
      wait_cycles(3 * sf_cycles());
      for (int c = 0; c < 2; c++) begin
        int lc1, lol1, att1, fail1;
        read_counts(c, lc1, lol1, att1, fail1);
        $display("LOL_CUT context %0d: lol_count %0d to %0d, %0d whole superframes, %0d cut", c,
                 lol[c], lol1, sb.sent_whole[c], sb.cut_sfs[c]);
        if (lol1 <= lol[c])
          osd_log::fail($sformatf("lol_cut: context %0d did not lose lock", c));
        else if (!lol_end_seen[c])
          osd_log::fail($sformatf("lol_cut: context %0d: no record after the loss of lock", c));
      end
    endtask

    // -------------------------------------------------------------------------
    // held_sof: the input stops just after a superframe's first beat
    // -------------------------------------------------------------------------
    // The lane holds the sof beat and fewer than L + D - 2 beats after it
    // when its input stops. The watchdog closes the open superframe and
    // sends the context to CMA, and the held sof beat must not open a
    // superframe when the input returns. The stop is placed from the LLR
    // sof beat of the superframe before, which leaves 55 cycles after the
    // input beat that completes L + D lane beats after it.
    longint unsigned beat_log[256];

    task log_beats(int c);
      forever begin
        @(negedge vif.clk);
        #1;
        beat_log[vif.cycle%256] = drv.beats[c];
      end
    endtask

    task held_sof_trial(int c, int after, int watchdog, int back);
      int              lookahead = (15 + cfg.p - 1) / cfg.p;
      int              delay_line = 32 / cfg.p + 1;
      longint unsigned stop_beat;
      longint unsigned limit;
      longint unsigned cut_before;
      longint          symbols;
      osd_log::note($sformatf("held_sof: stop %0d beats after sof, WATCHDOG %0d, back after %0d cycles",
                              after, watchdog, back));
      apb.write(osd_regmap::WATCHDOG, 32'(watchdog));

      // next sof beat of the lane, from the LLR sof beat
      limit = vif.cycle + 2 * sf_cycles();
      do @(negedge vif.clk);
      while (!(vif.llr_tvalid[c] && vif.llr_tuser[c][cfg.p+1]) && vif.cycle < limit);
      if (vif.cycle >= limit) begin
        osd_log::fail($sformatf("held_sof: no LLR sof beat on context %0d", c));
        return;
      end
      stop_beat = beat_log[(vif.cycle-55)%256] - longint'(lookahead + delay_line) +
          longint'(cfg.beats_per_sf() + after);
      while (drv.beats[c] < stop_beat) begin
        @(negedge vif.clk);
        #1;
      end
      drv.mute[c] = 1'b1;
      cut_before  = sb.cut_sfs[c];
      $display("HELD_SOF context %0d: input stopped after beat %0d in cycle %0d", c, drv.beats[c],
               vif.cycle);

      // closing beat at the expiry, then the input back
      limit = vif.cycle + longint'(watchdog) + 256;
      while (sb.cut_sfs[c] == cut_before && vif.cycle < limit) @(negedge vif.clk);
      sample_state(c);
      $display("HELD_SOF context %0d: %0d closing beats, %s", c, sb.cut_sfs[c] - cut_before,
               seen_state[c].name());
      if (sb.cut_sfs[c] != cut_before + 1 || seen_state[c] == LOCK_TRACK)
        osd_log::fail($sformatf("held_sof: context %0d not closed and out of TRACK at the expiry", c));
      wait_cycles(longint'(back));
      drv.mute[c] = 1'b0;

      // TRACK again and one whole superframe after it
      track_again(c, "held_sof", symbols);
      if (symbols < 0) return;
      begin
        longint unsigned whole = sb.sent_whole[c];
        limit = vif.cycle + 3 * sf_cycles();
        while (sb.sent_whole[c] == whole && vif.cycle < limit) @(negedge vif.clk);
      end
    endtask

    task test_held_sof();
      int              c = 0;
      longint unsigned start_beats[4];
      longint          symbols[4];
      void'($value$plusargs("held_ctx=%d", c));
      fork
        log_beats(c);
      join_none
      watch_sent(c);
      enable_set(4'(1 << c), start_beats);
      wait_track(4'(1 << c), '0, start_beats, 65536, symbols);
      if (symbols[c] < 0) begin
        osd_log::fail($sformatf("held_sof: context %0d not in TRACK", c));
        return;
      end
      held_sof_trial(c, 2, 150, 0);
      held_sof_trial(c, 5, 250, 700);
      held_sof_trial(c, 8, 350, 2000);
      $display("HELD_SOF context %0d: %0d whole superframes, %0d cut", c, sb.sent_whole[c],
               sb.cut_sfs[c]);
    endtask

    // -------------------------------------------------------------------------
    // miss_limit: TRACK held at miss_limit 0 and 1
    // -------------------------------------------------------------------------
    // With +ctx_snr_thresh=<hex> the threshold lies above the SNR of the
    // superframe that ends first in TRACK, which began before frame lock,
    // and below that of the framed ones, so that superframe must not count
    // a low SNR.
    task test_miss_limit();
      bit        [3:0] both = 4'b0011;
      longint unsigned start_beats[4];
      longint unsigned limit;
      int              held[4];
      bit              lost[4];
      bit       [15:0] snr_thresh;
      bit              snr_given = $value$plusargs("ctx_snr_thresh=%h", snr_thresh);
      if (cfg.nsc < 2) $fatal(1, "miss_limit: needs two contexts");

      // applied while OFF, before the enable
      for (int c = 0; c < 2; c++) begin
        if (snr_given)
          apb.write(osd_regmap::ctx(c, osd_regmap::SNR_THRESH), 32'(snr_thresh));
        apb.write(osd_regmap::ctx(c, osd_regmap::CPR), 32'h0000_0320 | (32'(c) << 16));
        apb.write(osd_regmap::ctx(c, osd_regmap::APPLY), 32'h1);
        wait_apply(c, 16);
        watch_sent(c);
        record_seen[c] = sb.sts_beats[c];
        held[c] = 0;
        lost[c] = 1'b0;
      end
      enable_set(both, start_beats);

      // four records in TRACK each, none after it in another state
      limit = vif.cycle + symbol_cycles(65536) + 5 * sf_cycles();
      while ((held[0] < 4 || held[1] < 4) && vif.cycle < limit) begin
        @(negedge vif.clk);
        for (int c = 0; c < 2; c++) begin
          osd_status_t r;
          if (!new_record(c)) continue;
          r = sb.prev_sts[c];
          if (r.state == LOCK_TRACK) begin
            if (held[c] == 0) begin
              $display("MISS_LIMIT context %0d: first record in TRACK, cycle %0d, framed %0d, %0d header matches, hdr_miss %0d, SNR %.2f dB",
                       c, vif.cycle, r.framed, r.hdr_matches, r.hdr_miss,
                       real'($signed(r.snr)) / 256.0);
              if (snr_given && (r.framed || $signed(r.snr) >= $signed(snr_thresh)))
                osd_log::fail($sformatf("miss_limit: context %0d: the first record in TRACK is framed or not below SNR_THRESH 0x%04h, so the case does not test the rule",
                                        c, snr_thresh));
            end
            if (!lost[c]) held[c]++;
          end else if (held[c] > 0 && !lost[c]) begin
            lost[c] = 1'b1;
            osd_log::fail($sformatf(
                          "miss_limit: context %0d (miss_limit %0d) left TRACK after %0d records, state %0d, lol_count %0d",
                          c, c, held[c], r.state, r.lol_count));
          end
          if (r.lol_count != 0 && !lost[c]) begin
            lost[c] = 1'b1;
            osd_log::fail($sformatf("miss_limit: context %0d (miss_limit %0d) lol_count %0d", c, c,
                                    r.lol_count));
          end
        end
      end
      for (int c = 0; c < 2; c++) begin
        int lc, lol, att, fail;
        read_counts(c, lc, lol, att, fail);
        sample_state(c);
        $display("MISS_LIMIT context %0d: miss_limit %0d, %s, %0d records in TRACK, lock_count %0d, lol_count %0d",
                 c, c, seen_state[c].name(), held[c], lc, lol);
        if (held[c] < 4 || seen_state[c] != LOCK_TRACK || lc != 1 || lol != 0)
          osd_log::fail($sformatf("miss_limit: context %0d (miss_limit %0d) does not hold TRACK", c, c));
      end
    endtask

    // -------------------------------------------------------------------------
    // sync_flush: an elastic-buffer error in SYNC after frame lock
    // -------------------------------------------------------------------------
    // Back-to-back beats on lane c until its buffer error, a move out of
    // SYNC with frame lock, or 16 superframes. INT_STATUS is read once more
    // after the move, which can be the error itself.
    task flood_until_error(int c, output bit [31:0] status, output longint unsigned start);
      longint unsigned limit;
      apb.write(osd_regmap::ctx(c, osd_regmap::INT_STATUS), 32'h3f);
      drv.dense[c] = 1'b1;
      start = vif.cycle;
      limit = vif.cycle + 16 * sf_cycles();
      do begin
        apb.read(osd_regmap::ctx(c, osd_regmap::INT_STATUS), status);
        if (status[3]) break;
        sample_state(c);
      end while (seen_state[c] == LOCK_SYNC && seen_framed[c] && vif.cycle < limit);
      drv.dense[c] = 1'b0;
      if (!status[3]) apb.read(osd_regmap::ctx(c, osd_regmap::INT_STATUS), status);
    endtask

    // SNR_THRESH 0x7F00 holds the context in SYNC after frame lock. From
    // the case's first clock step the beats come back to back until the
    // buffer overflows, and after the second step the threshold returns
    // to 0x0A00. The flush drops samples, so no superframe may then be
    // sent on the frame position found before it.
    task test_sync_flush();
      int              c = 0;
      longint unsigned steps[$];
      longint unsigned start_beats[4];
      longint          symbols[4];
      longint unsigned limit;
      longint unsigned start;
      bit       [31:0] v;
      read_ppm_steps(c, steps);
      if (steps.size() != 2) $fatal(1, "sync_flush: the case needs two clock steps");

      apb.write(osd_regmap::ACQ_WINDOW, 32'hffff);
      apb.write(osd_regmap::ctx(c, osd_regmap::SNR_THRESH), 32'h0000_7f00);
      watch_sent(c);
      enable_set(4'(1 << c), start_beats);

      // frame lock in SYNC, then the first step
      limit = vif.cycle + symbol_cycles(65536);
      do sample_state(c);
      while (!(seen_state[c] == LOCK_SYNC && seen_framed[c]) && vif.cycle < limit);
      if (!(seen_state[c] == LOCK_SYNC && seen_framed[c])) begin
        osd_log::fail($sformatf("sync_flush: context %0d without frame lock in SYNC", c));
        return;
      end
      $display("SYNC_FLUSH context %0d: frame lock in SYNC at stream symbol %0d", c,
               stream_symbol(c));
      while (stream_symbol(c) < steps[0]) begin
        sample_state(c);
        if (seen_state[c] != LOCK_SYNC) begin
          osd_log::fail($sformatf("sync_flush: context %0d left SYNC (%s) before the overflow", c,
                                  seen_state[c].name()));
          return;
        end
      end

      // back-to-back beats until the buffer error
      flood_until_error(c, v, start);
      if (!v[3]) begin
        osd_log::fail($sformatf("sync_flush: no buffer error while in SYNC with frame lock (%s, framed %0d) after %0d cycles of back-to-back beats",
                                seen_state[c].name(), seen_framed[c], vif.cycle - start));
        return;
      end
      sample_state(c);
      $display("SYNC_FLUSH context %0d: buffer error after %0d cycles of back-to-back beats, then %s framed %0d",
               c, vif.cycle - start, seen_state[c].name(), seen_framed[c]);

      // the line rate, the second step, the SNR threshold back
      while (stream_symbol(c) < steps[1]) @(negedge vif.clk);
      wait_free(c);
      apb.write(osd_regmap::ctx(c, osd_regmap::SNR_THRESH), 32'h0000_0a00);
      apb.write(osd_regmap::ctx(c, osd_regmap::APPLY), 32'h1);
      track_again(c, "sync_flush", symbols[c]);
      if (symbols[c] < 0) return;
      $display("SYNC_FLUSH context %0d: TRACK %0d symbols after SNR_THRESH 0x0A00", c, symbols[c]);
      sent_after("sync_flush", c, 3, 2);
    endtask

    // -------------------------------------------------------------------------
    // wd_lower: WATCHDOG lowered below a running count
    // -------------------------------------------------------------------------
    // The limit acts on the count of the cycle after the write, so the count
    // reaches it at the end of that cycle. The flag, the closing beat and
    // the interrupt then follow as after a count that reaches an unchanged
    // limit, which the first stop measures.
    int wd_close_delay;
    int wd_irq_delay;

    // mute a lane just after one of its beats; the cycle of that beat
    task stop_after_beat(int c, output longint unsigned last);
      do begin
        @(negedge vif.clk);
        #1;
      end while (!vif.in_valid[c]);
      drv.mute[c] = 1'b1;
      last = vif.cycle;
    endtask

    // closing beat and irq rise of lane c from now until limit, -1 if none
    task watch_expiry(int c, longint unsigned limit, output longint close_at,
                      output longint irq_at);
      close_at = -1;
      irq_at   = -1;
      while ((close_at < 0 || irq_at < 0) && vif.cycle < limit) begin
        @(negedge vif.clk);
        if (close_at < 0 && vif.llr_tvalid[c] && vif.llr_tuser[c][cfg.p+2])
          close_at = longint'(vif.cycle);
        if (irq_at < 0 && vif.irq) irq_at = longint'(vif.cycle);
      end
    endtask

    // wait for a sent superframe to be well under way on lane c
    task mid_superframe(int c);
      longint unsigned limit = vif.cycle + 2 * sf_cycles();
      do @(negedge vif.clk);
      while (!(vif.llr_tvalid[c] && vif.llr_tuser[c][cfg.p+1]) && vif.cycle < limit);
      wait_cycles(sf_cycles() / 4);
    endtask

    // the closing beat's record has cut and the watchdog flag
    task check_cut_record(int c, string where);
      wait_cycles(3);
      if (!sb.prev_sts[c].cut || !sb.prev_sts[c].err_flags[1])
        osd_log::fail($sformatf("%s: context %0d record after the closing beat: cut %0d, err_flags %b",
                                where, c, sb.prev_sts[c].cut, sb.prev_sts[c].err_flags));
    endtask

    // stop lane c, lower WATCHDOG from high to low after wait cycles, and
    // time the expiry against the measured delays
    task wd_lowered(int c, int high, int low, int wait_count, bit disable_pending);
      longint unsigned last;
      longint unsigned w;
      longint          close_at, irq_at;
      bit       [31:0] rdata;
      bit              err;
      int unsigned     waits;
      apb.write(osd_regmap::WATCHDOG, 32'(high));
      apb.write(osd_regmap::ctx(c, osd_regmap::INT_STATUS), 32'h3f);
      apb.write(osd_regmap::ctx(c, osd_regmap::INT_ENABLE), 32'h10);
      mid_superframe(c);
      stop_after_beat(c, last);
      if (disable_pending) begin
        wait_cycles(20);
        apb.write(osd_regmap::ctx(c, osd_regmap::CTRL), 32'(mod16_of(c)) << 1);
        apb.write(osd_regmap::ctx(c, osd_regmap::APPLY), 32'h1);
        wait_until(last + longint'(wait_count) - 8);
        apb.read(osd_regmap::ctx(c, osd_regmap::APPLY), rdata);
        if (!rdata[0]) osd_log::fail("wd_lower: disable applied before the expiry");
      end
      // setup phase in the cycle before, access phase wait_count cycles after the beat
      wait_until(last + longint'(wait_count) - 2);
      apb.access(1'b1, osd_regmap::WATCHDOG, 32'(low), rdata, err, 1'b0, waits);
      w = vif.cycle - 1;
      watch_expiry(c, w + 3000, close_at, irq_at);
      $display("WD_LOWER context %0d: stopped after cycle %0d, WATCHDOG %0d to %0d in cycle %0d, closing beat in %0d, irq in %0d, expected %0d and %0d",
               c, last, high, low, w, close_at, irq_at, w + 1 + wd_close_delay,
               w + 1 + wd_irq_delay);
      if (close_at != longint'(w + 1 + wd_close_delay) || irq_at != longint'(w + 1 + wd_irq_delay))
        osd_log::fail($sformatf("wd_lower: WATCHDOG %0d to %0d after %0d cycles: no expiry in the next cycle",
                                high, low, wait_count));
      else check_cut_record(c, "wd_lower");

      // a pending disable takes the expiry
      if (disable_pending) begin
        osd_lock_e state;
        bit        framed;
        wait_cycles(16);
        apb.read(osd_regmap::ctx(c, osd_regmap::APPLY), rdata);
        read_state(c, state, framed);
        $display("WD_LOWER context %0d: APPLY %0d, %s after the expiry", c, rdata[0], state.name());
        if (rdata[0] || state != LOCK_OFF)
          osd_log::fail($sformatf("wd_lower: pending disable of context %0d not applied (APPLY %0d, %s)",
                                  c, rdata[0], state.name()));
      end
      apb.write(osd_regmap::ctx(c, osd_regmap::INT_ENABLE), 32'h0);
      apb.write(osd_regmap::ctx(c, osd_regmap::INT_STATUS), 32'h3f);
      drv.mute[c] = 1'b0;
    endtask

    task test_wd_lower();
      longint          symbols;
      longint unsigned last;
      longint          close_at, irq_at;
      bit              tracking;
      if (cfg.nsc < 2) $fatal(1, "wd_lower: needs two contexts");
      apb.write(osd_regmap::WATCHDOG, 400);
      track_both("wd_lower", tracking);
      if (!tracking) return;

      // an unchanged limit of 400 on context 1: the count reaches it at the
      // end of the 400th cycle without a beat
      apb.write(osd_regmap::ctx(1, osd_regmap::INT_STATUS), 32'h3f);
      apb.write(osd_regmap::ctx(1, osd_regmap::INT_ENABLE), 32'h10);
      mid_superframe(1);
      stop_after_beat(1, last);
      watch_expiry(1, last + 400 + 256, close_at, irq_at);
      $display("WD_LOWER context 1: stopped after cycle %0d, WATCHDOG 400, closing beat in %0d, irq in %0d",
               last, close_at, irq_at);
      if (close_at < 0 || irq_at < 0) begin
        osd_log::fail("wd_lower: no expiry at an unchanged limit");
        return;
      end
      wd_close_delay = int'(close_at - longint'(last + 400));
      wd_irq_delay   = int'(irq_at - longint'(last + 400));
      check_cut_record(1, "wd_lower at 400");
      apb.write(osd_regmap::ctx(1, osd_regmap::INT_ENABLE), 32'h0);
      apb.write(osd_regmap::ctx(1, osd_regmap::INT_STATUS), 32'h3f);
      drv.mute[1] = 1'b0;

      // 400 to 50 after 80 cycles with a disable pending on context 0
      wd_lowered(0, 400, 50, 80, 1'b1);

      // 1,000 to 100 after 300 cycles on context 1, tracking again
      track_again(1, "wd_lower", symbols);
      if (symbols < 0) return;
      wd_lowered(1, 1000, 100, 300, 1'b0);
    endtask

    // -------------------------------------------------------------------------
    // Case metadata
    // -------------------------------------------------------------------------
    // value of a "key value" line of a lane's case metadata
    function real meta_real(int c, string key);
      string name = $sformatf("%s/%s.sc%0d.meta", cfg.case_dir, cfg.case_name, c);
      int    fd = $fopen(name, "r");
      string line;
      real   value;
      bit    found = 1'b0;
      if (fd == 0) $fatal(1, "cannot open %s", name);
      while (!found && $fgets(line, fd) != 0)
        if (line.len() > key.len() && line.substr(0, key.len()) == {key, " "})
          found = $sscanf(line.substr(key.len() + 1, line.len() - 1), "%f", value) == 1;
      $fclose(fd);
      if (!found) $fatal(1, "%s has no %s", name, key);
      return value;
    endfunction

    // -------------------------------------------------------------------------
    // edge_race: a header across the end of the first miss period in SYNC
    // -------------------------------------------------------------------------
    // A lone context 3 MHz inside +Rs/8 gets the right estimate with the
    // edge flag set. The context leaves the slot table while it is in FOE,
    // so the estimate is written only when the table returns, and the input
    // pauses over that write. The search therefore starts on the input beat
    // after the pause, and the header of a later superframe is placed with
    // edge_lead of its 64/P beats inside the first 8192/P beats of the
    // search. The context must not track on a word Rs/4 from the estimate.
    //
    // With edge_mute the lane loses that many beats from the fifth beat of
    // the header one superframe earlier, so the first miss period finds no
    // header and, with edge_lead near -edge_mute - 2, the retry's hold
    // rises as the next header is evaluated. The attempt then fails on the
    // retry word. With edge_expire the next attempt keeps
    // its estimate unwritten until an ACQ_WINDOW of one round ends it, so its
    // apply-frequency is still pending at the CMA entry after the backoff.
    localparam real SYMBOL_RATE = 3.125e9;

    // Wait for context c to reach FOE, then give it no slot, reserved or
    // spare, so its estimate stays unwritten
    task park_in_foe(int c, bit [31:0] table_none, longint unsigned limit, string when,
                     output bit parked);
      do sample_state(c);
      while (seen_state[c] != LOCK_FOE && vif.cycle < limit);
      parked = seen_state[c] == LOCK_FOE;
      if (!parked) begin
        osd_log::fail($sformatf("edge_race: context %0d not in FOE%s (%s)", c, when,
                                seen_state[c].name()));
        return;
      end
      apb.write(osd_regmap::SLOT_TABLE0, table_none);
      apb.write(osd_regmap::SLOT_TABLE1, table_none);
      apb.write(osd_regmap::CAPS, 32'h0808_0808 & ~(32'h1f << 8 * c));
      apb.write(osd_regmap::TABLE_APPLY, 32'h1);
    endtask

    task test_edge_race();
      int              c = 0;
      int              lead = 14;
      int              mute = 0;
      bit              expire = 1'b0;
      int              bps = cfg.beats_per_sf();
      longint          start_symbol;
      longint          true_word;
      longint          estimate;
      longint          header_beat;
      longint          pause_beat;
      longint          superframe = 1;
      longint unsigned start_beats[4];
      longint          symbols[4];
      longint unsigned limit;
      longint unsigned pause_cycle;
      bit       [31:0] word;
      bit       [31:0] table_none;
      osd_lock_e       state;
      bit              framed;
      bit              parked;
      void'($value$plusargs("edge_lead=%d", lead));
      void'($value$plusargs("edge_mute=%d", mute));
      expire = $test$plusargs("edge_expire");
      start_symbol = longint'(meta_real(c, "start_symbol"));
      true_word = longint'(meta_real(c, "freq_hz") / (2.0 * SYMBOL_RATE) * 4294967296.0);
      table_none = osd_regmap::table_reset(cfg.nsc) & ~(32'hf << 4 * c);

      watch_sent(c);
      enable_set(4'(1 << c), start_beats);

      // no slot for the context from its FOE on
      limit = vif.cycle + symbol_cycles(65536);
      park_in_foe(c, table_none, limit, "", parked);
      if (!parked) return;

      // the estimate, held back from the NCO
      do apb.read(osd_regmap::ctx(c, osd_regmap::FOE_WORD), word);
      while (word == 0 && vif.cycle < limit);
      read_state(c, state, framed);
      estimate = longint'($signed(word));
      $display("EDGE_RACE context %0d: estimate 0x%08h in cycle %0d, channel 0x%08h, state %s", c,
               word, vif.cycle, 32'(true_word), state.name());
      if (word == 0 || state != LOCK_FOE) begin
        osd_log::fail("edge_race: no estimate held back in FOE");
        return;
      end
      if (estimate - true_word > (1 << 26) || true_word - estimate > (1 << 26)) begin
        osd_log::fail("edge_race: the estimate is not the channel's offset, so the race is not set up");
        return;
      end

      // The lane takes no file line during the pause, so the first beat of
      // the search is beat pause_beat of the case and case beat b is beat
      // b - pause_beat + 1 of the search.
      do begin
        superframe++;
        header_beat = (superframe * SF_SYMBOLS - start_symbol) / cfg.p;
        pause_beat  = header_beat + lead - bps;
      end while (pause_beat < longint'(drv.file_beats[c]) + 8);
      while (longint'(drv.file_beats[c]) < pause_beat) begin
        @(negedge vif.clk);
        #1;
      end
      drv.pace[c] = 32'h7fff_ffff;
      pause_cycle = vif.cycle;
      apb.write(osd_regmap::SLOT_TABLE0, osd_regmap::table_reset(cfg.nsc));
      apb.write(osd_regmap::SLOT_TABLE1, osd_regmap::table_reset(cfg.nsc));
      apb.write(osd_regmap::CAPS, 32'h0808_0808);
      apb.write(osd_regmap::TABLE_APPLY, 32'h1);
      do sample_state(c);
      while (seen_state[c] == LOCK_FOE && vif.cycle < pause_cycle + 2048);
      drv.pace[c] = 1;
      $display("EDGE_RACE context %0d: input paused after case beat %0d for %0d cycles, %s, header of superframe %0d from case beat %0d lane %0d, %0d of its beats in the first %0d",
               c, pause_beat, vif.cycle - pause_cycle, seen_state[c].name(), superframe,
               header_beat, (superframe * SF_SYMBOLS - start_symbol) % cfg.p, lead, bps);
      if (seen_state[c] != LOCK_SYNC) begin
        osd_log::fail($sformatf("edge_race: context %0d not in SYNC after the write", c));
        return;
      end

      // the earlier header lost
      if (mute > 0) begin
        longint first_muted = header_beat - bps + 4;
        if (first_muted < longint'(drv.file_beats[c]))
          osd_log::fail($sformatf("edge_race: case beat %0d already taken at edge_lead %0d",
                                  first_muted, lead));
        while (longint'(drv.file_beats[c]) < first_muted) begin
          @(negedge vif.clk);
          #1;
        end
        drv.mute[c] = 1'b1;
        while (longint'(drv.file_beats[c]) < first_muted + mute) begin
          @(negedge vif.clk);
          #1;
        end
        drv.mute[c] = 1'b0;
        $display("EDGE_RACE context %0d: case beats %0d to %0d lost", c, first_muted,
                 first_muted + mute - 1);
      end

      // an estimate left pending through an expiry and a backoff
      if (expire) begin
        bit [31:0] retry;
        limit = vif.cycle + symbol_cycles(65536);
        do sample_state(c);
        while (seen_state[c] != LOCK_BACKOFF && vif.cycle < limit);
        apb.read(osd_regmap::ctx(c, osd_regmap::FOE_WORD), retry);
        $display("EDGE_RACE context %0d: %s in cycle %0d on word 0x%08h", c, seen_state[c].name(),
                 vif.cycle, retry);
        park_in_foe(c, table_none, limit, " after a failed attempt", parked);
        if (!parked) return;
        do apb.read(osd_regmap::ctx(c, osd_regmap::FOE_WORD), word);
        while (word == retry && vif.cycle < limit);
        read_state(c, state, framed);
        if (word == retry || state != LOCK_FOE) begin
          osd_log::fail("edge_race: no estimate held back in the second FOE");
          return;
        end
        apb.write(osd_regmap::ACQ_WINDOW, 32'h1);
        do sample_state(c);
        while (seen_state[c] != LOCK_BACKOFF && vif.cycle < limit);
        apb.write(osd_regmap::ACQ_WINDOW, 32'(cfg.acq_window_reset()));
        apb.write(osd_regmap::SLOT_TABLE0, osd_regmap::table_reset(cfg.nsc));
        apb.write(osd_regmap::SLOT_TABLE1, osd_regmap::table_reset(cfg.nsc));
        apb.write(osd_regmap::CAPS, 32'h0808_0808);
        apb.write(osd_regmap::TABLE_APPLY, 32'h1);
        $display("EDGE_RACE context %0d: estimate 0x%08h held back, %s in cycle %0d", c, word,
                 seen_state[c].name(), vif.cycle);
        if (seen_state[c] != LOCK_BACKOFF) begin
          osd_log::fail($sformatf("edge_race: context %0d not in BACKOFF after ACQ_WINDOW 1", c));
          return;
        end
      end

      // TRACK on the estimate, and whole superframes with their header
      start_beats[c] = drv.beats[c];
      wait_track(4'(1 << c), '0, start_beats, 65536, symbols);
      apb.read(osd_regmap::ctx(c, osd_regmap::FOE_WORD), word);
      $display("EDGE_RACE context %0d: %s after %0d symbols, word 0x%08h", c, seen_state[c].name(),
               symbols[c], word);
      if (symbols[c] < 0) begin
        osd_log::fail($sformatf("edge_race: context %0d not in TRACK", c));
        return;
      end
      if (longint'($signed(word)) - true_word > (1 << 26) ||
          true_word - longint'($signed(word)) > (1 << 26))
        osd_log::fail($sformatf("edge_race: context %0d in TRACK on word 0x%08h, estimate 0x%08h",
                                c, word, 32'(estimate)));
      sent_after("edge_race", c, 4, 3);
    endtask

    // -------------------------------------------------------------------------
    // sync_flush_repeat: every buffer error in SYNC fails the attempt
    // -------------------------------------------------------------------------
    // SNR_THRESH 0x7F00 holds the context in SYNC after frame lock, and its
    // beats come back to back until the elastic buffer overflows, in every
    // attempt. Each overflow must enter BACKOFF with one more failure and no
    // loss of lock, so a leaf that overflows in every attempt backs off.
    task test_sync_flush_repeat();
      int              c = 0;
      int              errors = 2;
      longint unsigned start_beats[4];
      longint unsigned limit;
      longint unsigned start;
      int              lock_count, lol_count, attempts, failures;
      int              lock_before, lol_before, attempts_before, failures_before;
      bit       [31:0] v;
      void'($value$plusargs("flush_errors=%d", errors));
      apb.write(osd_regmap::ACQ_WINDOW, 32'hffff);
      apb.write(osd_regmap::ctx(c, osd_regmap::SNR_THRESH), 32'h0000_7f00);
      enable_set(4'(1 << c), start_beats);

      for (int n = 1; n <= errors; n++) begin
        // frame lock in SYNC
        limit = vif.cycle + symbol_cycles(65536) + round_cycles() * 256;
        do sample_state(c);
        while (!(seen_state[c] == LOCK_SYNC && seen_framed[c]) && vif.cycle < limit);
        if (!(seen_state[c] == LOCK_SYNC && seen_framed[c])) begin
          osd_log::fail($sformatf("sync_flush_repeat: attempt %0d of context %0d without frame lock in SYNC (%s)",
                                  n, c, seen_state[c].name()));
          return;
        end
        read_counts(c, lock_before, lol_before, attempts_before, failures_before);

        // back-to-back beats until the buffer error
        flood_until_error(c, v, start);
        sample_state(c);
        read_counts(c, lock_count, lol_count, attempts, failures);
        $display("SYNC_FLUSH_REPEAT context %0d: buffer error %0d after %0d cycles of back-to-back beats, then %s, attempts %0d to %0d, failures %0d to %0d, lol_count %0d",
                 c, n, vif.cycle - start, seen_state[c].name(), attempts_before, attempts,
                 failures_before, failures, lol_count);
        if (!v[3]) begin
          osd_log::fail($sformatf("sync_flush_repeat: no buffer error in SYNC (%s, framed %0d)",
                                  seen_state[c].name(), seen_framed[c]));
          return;
        end
        if (seen_state[c] != LOCK_BACKOFF || failures != failures_before + 1 ||
            lol_count != lol_before || lock_count != 0)
          osd_log::fail($sformatf("sync_flush_repeat: buffer error %0d in SYNC gave %s with failures %0d to %0d and lol_count %0d, not BACKOFF with one more failure",
                                  n, seen_state[c].name(), failures_before, failures, lol_count));
      end
    endtask

    // -------------------------------------------------------------------------
    // cut_tail: a superframe cut by the watchdog ends once
    // -------------------------------------------------------------------------
    // The input of a tracking context stops a quarter (context 0) or three
    // quarters (context 1) into a superframe being sent. The watchdog closes
    // it, and when the input returns the rest of its beats arrive and must
    // end nothing. The record after the closing beat is the only one of
    // that superframe, and the next is that of a superframe after it. That
    // one ends a superframe after its sof beat, or later when a frame lock
    // of the new attempt moves its end.
    task cut_tail_trial(int c, int eighths, int watchdog, int back);
      longint unsigned limit;
      longint unsigned last;
      longint unsigned cut_before = sb.cut_sfs[c];
      longint unsigned records;
      longint unsigned cut_cycle;
      osd_status_t     r;

      // stop eighths / 8 of a superframe after an LLR sof beat
      limit = vif.cycle + 2 * sf_cycles();
      do @(negedge vif.clk);
      while (!(vif.llr_tvalid[c] && vif.llr_tuser[c][cfg.p+1]) && vif.cycle < limit);
      wait_cycles(sf_cycles() * longint'(eighths) / 8);
      stop_after_beat(c, last);

      // closing beat and its record
      limit = vif.cycle + longint'(watchdog) + 256;
      while (sb.cut_sfs[c] == cut_before && vif.cycle < limit) @(negedge vif.clk);
      cut_cycle = vif.cycle;
      wait_cycles(3);
      r = sb.prev_sts[c];
      $display("CUT_TAIL context %0d: input stopped after cycle %0d, closing beat in cycle %0d, its sof in cycle %0d, record sf_count %0d, cut %0d, err_flags %b",
               c, last, cut_cycle, sb.cut_sof_cycle[c], r.sf_count, r.cut, r.err_flags);
      if (sb.cut_sfs[c] != cut_before + 1 || !r.cut || !r.err_flags[1]) begin
        osd_log::fail($sformatf("cut_tail: context %0d not closed by the watchdog", c));
        drv.mute[c] = 1'b0;
        return;
      end
      wait_cycles(longint'(back));
      drv.mute[c] = 1'b0;

      // the next record, of the superframe after the cut one
      records = sb.sts_beats[c];
      limit = vif.cycle + 4 * sf_cycles();
      while (sb.sts_beats[c] == records && vif.cycle < limit) @(negedge vif.clk);
      if (sb.sts_beats[c] == records) begin
        osd_log::fail($sformatf("cut_tail: context %0d: no record after the closing beat", c));
        return;
      end
      r = sb.prev_sts[c];
      $display("CUT_TAIL context %0d: next record in cycle %0d, sf_count %0d, state %0d, framed %0d, cut %0d",
               c, vif.cycle - 1, r.sf_count, r.state, r.framed, r.cut);
    endtask

    task test_cut_tail();
      int watchdog = 300;
      bit tracking;
      if (cfg.nsc < 2) $fatal(1, "cut_tail: needs two contexts");
      apb.write(osd_regmap::WATCHDOG, 32'(watchdog));
      watch_sent(0);
      watch_sent(1);
      track_both("cut_tail", tracking);
      if (!tracking) return;
      wait_cycles(2 * sf_cycles());
      fork
        cut_tail_trial(0, 2, watchdog, 100);
        cut_tail_trial(1, 6, watchdog, 100);
      join
      for (int c = 0; c < 2; c++)
        $display("CUT_TAIL context %0d: %0d whole superframes, %0d cut, %0d status records, %0d second ends",
                 c, sb.sent_whole[c], sb.cut_sfs[c], sb.sts_beats[c], sb.cut_ends[c]);
    endtask

    // -------------------------------------------------------------------------
    // Rules reached
    // -------------------------------------------------------------------------
    // Every run prints the rule hits of the probe models. A rule named in
    // +reach=<rule>[,<rule>] must have been hit at least once.
    function void reach_check();
      string  counters[6] = '{"hold_ignored", "hold_dropped", "mark_reported", "mark_flushed",
                              "entry_dropped", "sof_closing"};
      string  rules   [4] = '{"hold", "mark", "entry", "sof_closing"};
      int     first   [4] = '{0, 2, 4, 5};
      int     last    [4] = '{1, 3, 4, 5};
      longint hits    [6];
      string  wanted = "";
      void'($value$plusargs("reach=%s", wanted));
      wanted = {",", wanted, ","};
      for (int n = 0; n < 6; n++) begin
        hits[n] = osd_rule_hits(n);
        $display("REACH %-13s %0d", counters[n], hits[n]);
      end
      for (int r = 0; r < 4; r++) begin
        longint total = 0;
        bit     found = 1'b0;
        string  key = {",", rules[r], ","};
        for (int i = 0; i + key.len() <= wanted.len(); i++)
          if (wanted.substr(i, i + key.len() - 1) == key) found = 1'b1;
        if (!found) continue;
        for (int n = first[r]; n <= last[r]; n++) if (hits[n] > 0) total += hits[n];
        if (total == 0) osd_log::fail($sformatf("reach: rule %s not reached", rules[r]));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Run
    // -------------------------------------------------------------------------
    task run();
      int model_on = 1;
      void'($value$plusargs("model=%d", model_on));
      if (model_on != 0) sb.attach(apb_vif, vif);
      apb.idle();
      vif.rst_n = 1'b0;
      fork
        drv.run();
        mon.run();
        sb.run();
      join_none
      wait_cycles(longint'(rng.range(2, 10)));
      release_reset(1'b1);
      $display("test %s, build nsc %0d p %0d ntaps %0d slot_cycles %0d lead %0d, seed %0d",
               cfg.test, cfg.nsc, cfg.p, cfg.ntaps, cfg.slot_cycles, cfg.lead, cfg.seed);
      case (cfg.test)
        "smoke":             test_smoke();
        "reset_mid_traffic": test_reset_mid_traffic();
        "acq_all":           test_acq_all();
        "isolation":         test_isolation();
        "llr_vs_model":      test_llr_vs_model();
        "backoff":           test_backoff();
        "corner":            test_corner();
        "resets":            test_resets();
        "sync_thresh":       test_sync_thresh();
        "lol_irq":           test_lol_irq();
        "foe_fail":          test_foe_fail();
        "dark_return":       test_dark_return();
        "buf_error":         test_buf_error();
        "iso_mod":           test_iso_mod();
        "sent_track":        test_sent_track();
        "lol_cut":           test_lol_cut();
        "held_sof":          test_held_sof();
        "miss_limit":        test_miss_limit();
        "sync_flush":        test_sync_flush();
        "wd_lower":          test_wd_lower();
        "edge_race":         test_edge_race();
        "sync_flush_repeat": test_sync_flush_repeat();
        "cut_tail":          test_cut_tail();
        default:             $fatal(1, "unknown test %s", cfg.test);
      endcase
      wait_cycles(4);
      mon.finish();
      sb.summary();
      reach_check();
    endtask
  endclass

endpackage
