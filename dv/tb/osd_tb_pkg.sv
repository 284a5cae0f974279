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
    bit stop;
    longint unsigned beats[4];  // valid beats driven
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

    function new(osd_tb_cfg cfg);
      this.cfg = cfg;
      chain = null;
      for (int c = 0; c < 4; c++) begin
        first_track_cycle[c] = -1;
        hdr_thresh_known[c] = 1'b0;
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
      end
    endfunction

    // a context leaves OFF: its first status beat has sf_count 1
    function void context_restart(int c);
      have_sts[c]     = 1'b0;
      expect_first[c] = 1'b1;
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

      // osd_demap model, compared only when the chained model is off
      begin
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
                          "lane %0d beat %0d: LLR differs from the model\n  dut   %s\n  model %h %0d %h",
                          c,
                          beat_idx[c] - 1,
                          b.image(),
                          exp_user,
                          exp_last,
                          exp_data
                          ));
          model_llr_checked[c]++;
        end
      end
    endfunction

    function void sts(osd_sts_beat b);
      int          c = b.lane;
      osd_status_t r = b.rec;
      sts_beats[c]++;

      if (r.reserved_hi != 0 || r.reserved_lo != 0 || r.err_flags[7:3] != 0)
        osd_log::fail($sformatf("lane %0d: status reserved bits set %h", c, r));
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
        if (!r.framed)
          osd_log::fail($sformatf("lane %0d: a sent superframe reports framed clear", c));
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
    virtual osd_port_if vif;
    osd_tb_cfg          cfg;
    osd_scoreboard      sb;
    int                 dump_fd;
    int                 dump_lane;
    int                 ref_fd;
    longint unsigned    ref_lines;
    bit                 ref_mismatch;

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
      if ($value$plusargs("dump=%s", dump_name)) begin
        dump_fd = $fopen(dump_name, "w");
        if (dump_fd == 0) $fatal(1, "cannot write %s", dump_name);
      end
      if ($value$plusargs("iso_ref=%s", ref_name)) begin
        ref_fd = $fopen(ref_name, "r");
        if (ref_fd == 0) $fatal(1, "cannot read %s", ref_name);
      end
    endfunction

    // Compare one line of the chosen lane with the reference run.
    function void record(string image);
      if (dump_fd != 0) $fdisplay(dump_fd, "%s", image);
      if (ref_fd != 0 && !ref_mismatch) begin
        string expected;
        if ($fgets(expected, ref_fd) == 0) begin
          osd_log::fail(
              $sformatf(
              "isolation: lane %0d has more beats than the reference run: %s", dump_lane, image));
          ref_mismatch = 1'b1;
        end else begin
          ref_lines++;
          if (expected.len() > 0 && expected.getc(expected.len() - 1) == "\n")
            expected = expected.substr(0, expected.len() - 2);
          if (expected != image) begin
            osd_log::fail($sformatf(
                          "isolation: lane %0d differs at line %0d\n  ref %s\n  now %s",
                          dump_lane,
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
          if (llr_beats[i].lane == dump_lane) record(llr_beats[i].image());
        end
        foreach (sts_beats[i]) begin
          sb.sts(sts_beats[i]);
          if (sts_beats[i].lane == dump_lane) record(sts_beats[i].image());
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

    function new(osd_tb_cfg cfg, virtual osd_apb_if apb_vif, virtual osd_port_if vif);
      this.cfg     = cfg;
      this.apb_vif = apb_vif;
      this.vif     = vif;
      apb          = new(apb_vif);
      drv          = new(vif, cfg);
      sb           = new(cfg);
      mon          = new(vif, cfg, sb);
      rng          = new(64'(cfg.seed) + 64'h1000);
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
      check_reg(osd_regmap::ACQ_WINDOW, 64, "ACQ_WINDOW");
      check_reg(osd_regmap::WATCHDOG, 4096, "WATCHDOG");
      check_reg(osd_regmap::FOE_LIMIT, 2048, "FOE_LIMIT");
      check_reg(osd_regmap::FOE_THRESH, 32'h0800, "FOE_THRESH");
      check_reg(osd_regmap::SING_THRESH, 32'h1999, "SING_THRESH");
      check_reg(osd_regmap::IRQ_STATUS, 0, "IRQ_STATUS");
      for (int c = 0; c < cfg.nsc; c++) begin
        string n = $sformatf("context %0d ", c);
        check_reg(osd_regmap::ctx(c, osd_regmap::CTRL), 0, {n, "CTRL"});
        check_reg(osd_regmap::ctx(c, osd_regmap::APPLY), 0, {n, "APPLY"});
        check_reg(osd_regmap::ctx(c, osd_regmap::STEPS), 32'h0007_0606, {n, "STEPS"});
        check_reg(osd_regmap::ctx(c, osd_regmap::TR_GAINS), 32'h0904_0c06, {n, "TR_GAINS"});
        check_reg(osd_regmap::ctx(c, osd_regmap::LOOP_GAINS), 32'h090a_0804, {n, "LOOP_GAINS"});
        check_reg(osd_regmap::ctx(c, osd_regmap::CPR), 32'h0004_0320, {n, "CPR"});
        check_reg(osd_regmap::ctx(c, osd_regmap::LLR), 32'h0080_6020, {n, "LLR"});
        check_reg(osd_regmap::ctx(c, osd_regmap::SNR_THRESH), 32'h0000_0a00, {n, "SNR_THRESH"});
        check_reg(osd_regmap::ctx(c, osd_regmap::CMA_THRESH), 32'h0000_3600, {n, "CMA_THRESH"});
        check_reg(osd_regmap::ctx(c, osd_regmap::CMA_UPDATES), 800, {n, "CMA_UPDATES"});
        check_reg(osd_regmap::ctx(c, osd_regmap::SYNC_UPDATES), 32'h00c8_00c8, {n, "SYNC_UPDATES"});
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

    // every context on, starting from OFF, each applied within a few cycles
    task enable_all();
      for (int c = 0; c < cfg.nsc; c++) begin
        osd_lock_e state;
        bit        framed;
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

    // -------------------------------------------------------------------------
    // acq_all: time from enable to TRACK, in input symbols
    // -------------------------------------------------------------------------
    task test_acq_all();
      int              lone = -1;
      longint unsigned target;
      longint unsigned start_beats[4];
      longint unsigned symbols    [4];
      bit              done       [4];
      bit              active     [4];
      osd_lock_e       last_state [4];
      bit              last_framed[4];
      int              left = 0;
      longint unsigned limit;
      void'($value$plusargs("acq_lone=%d", lone));
      target = (lone >= 0) ? 32768 : 65536;
      limit  = vif.cycle + target * 4 / longint'(cfg.p) + 4096;
      for (int c = 0; c < cfg.nsc; c++) begin
        active[c]      = (lone < 0) || (lone == c);
        done[c]        = 1'b0;
        last_state[c]  = LOCK_OFF;
        last_framed[c] = 1'b0;
        if (active[c]) left++;
      end
      // enable together: shadows first, then the APPLY bits back to back
      for (int c = 0; c < cfg.nsc; c++)
        if (active[c])
          apb.write(osd_regmap::ctx(c, osd_regmap::CTRL), 32'h1 | (32'(mod16_of(c)) << 1));
      for (int c = 0; c < cfg.nsc; c++)
        if (active[c]) begin
          sb.context_restart(c);
          apb.write(osd_regmap::ctx(c, osd_regmap::APPLY), 32'h1);
          start_beats[c] = drv.beats[c];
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
                        "context %0d: not in TRACK after %0d symbols, target %0d",
                        c,
                        (drv.beats[c] - start_beats[c]) * longint'(cfg.p),
                        target
                        ));
        end else begin
          $display("ACQ context %0d: TRACK after %0d symbols, target %0d, %s", c, symbols[c],
                   target, symbols[c] <= target ? "met" : "MISSED");
          if (symbols[c] > target)
            osd_log::fail($sformatf("context %0d: acquisition target missed", c));
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // isolation: run twice, the second run disturbs the other contexts
    // -------------------------------------------------------------------------
    task test_isolation();
      int              chosen = 0;
      int              variant = 0;
      int              sfs = 3;
      longint unsigned limit;
      longint unsigned stop_at;
      osd_lock_e       state;
      bit              framed;
      void'($value$plusargs("iso_ctx=%d", chosen));
      void'($value$plusargs("iso_variant=%d", variant));
      void'($value$plusargs("iso_sfs=%d", sfs));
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
      stop_at = vif.cycle + longint'(sfs) * sf_cycles();
      if (variant != 0) begin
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
          control(c, 1'b1, mod16_of(c), 1'b1);
        end
      end
      while (vif.cycle < stop_at) @(negedge vif.clk);
      if (sb.llr_sfs[chosen] == 0)
        osd_log::fail($sformatf("isolation: context %0d sent no whole superframe", chosen));
    endtask

    // -------------------------------------------------------------------------
    // llr_vs_model
    // -------------------------------------------------------------------------
    task test_llr_vs_model();
      int sfs = 4;
      void'($value$plusargs("sfs=%d", sfs));
      enable_all();
      wait_cycles(longint'(sfs) * sf_cycles());
      for (int c = 0; c < cfg.nsc; c++)
        if (sb.model_llr_checked[c] == 0)
          osd_log::fail($sformatf("context %0d: no LLR beat compared with the model", c));
      if (sb.uncovered() != 0)
        osd_log::fail($sformatf("%0d stream beats not compared with the model", sb.uncovered()));
    endtask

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
        default:             $fatal(1, "unknown test %s", cfg.test);
      endcase
      wait_cycles(4);
      mon.finish();
      sb.summary();
    endtask
  endclass

endpackage
