// =============================================================================
// osd_stream_dump.sv : LLR and status streams to text files
// =============================================================================

module osd_stream_dump
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    osd_port_if port
);

  timeunit 1ps; timeprecision 1ps;

  localparam int NSC = CFG.nsc;
  localparam int P = CFG.p;
  localparam int LLR_BITS = 6;
  localparam int LLRS_PER_SYMBOL = 8;

  // status record fields, interface specification section 8
  localparam int NFIELDS = 13;
  localparam int SNR_FIELD = 7;
  localparam int FIELD_LSB[NFIELDS] = '{0, 16, 19, 20, 21, 22, 24, 32, 48, 64, 72, 80, 96};
  localparam int FIELD_WIDTH[NFIELDS] = '{16, 3, 1, 1, 1, 1, 8, 16, 16, 8, 8, 16, 16};

  string field_name[NFIELDS] = '{
      "sf_count",
      "state",
      "framed",
      "cut",
      "hdr_miss",
      "mod16",
      "hdr_matches",
      "snr",
      "slip_count",
      "slips",
      "err_flags",
      "lock_count",
      "lol_count"
  };

  int sts_fd;
  int llr_fd;

  initial begin
    string name;

    sts_fd = 0;
    llr_fd = 0;

    // status header
    if ($value$plusargs("sts_dump=%s", name)) begin
      string header = "# cycle ctx";
      sts_fd = $fopen(name, "w");
      if (sts_fd == 0) $fatal(1, "cannot open status dump %s", name);
      foreach (field_name[i]) header = {header, " ", field_name[i]};
      $fdisplay(sts_fd, "%s", header);
    end

    // LLR header, one column per symbol, polarization and bit
    if ($value$plusargs("llr_dump=%s", name)) begin
      string header = "# cycle ctx cut sof mod16 payload tlast";
      llr_fd = $fopen(name, "w");
      if (llr_fd == 0) $fatal(1, "cannot open LLR dump %s", name);
      for (int j = 0; j < P; j++)
      for (int q = 0; q < 2; q++)
      for (int b = 0; b < 4; b++) header = {header, $sformatf(" s%0d%s%0d", j, q ? "y" : "x", b)};
      $fdisplay(llr_fd, "%s", header);
    end
  end

  // ---------------------------------------------------------------------------
  // One line per beat
  // ---------------------------------------------------------------------------
  function automatic string sts_line(int c);
    string line = $sformatf("%0d %0d", port.cycle, c);
    for (int i = 0; i < NFIELDS; i++) begin
      logic [127:0] raw = port.sts_tdata[c] >> FIELD_LSB[i];
      longint value = longint'(raw[15:0]) & ((longint'(1) << FIELD_WIDTH[i]) - 1);
      if (i == SNR_FIELD && value >= 32768) value -= 65536;
      line = {line, $sformatf(" %0d", value)};
    end
    return line;
  endfunction

  function automatic string llr_line(int c);
    logic [10:0] user = port.llr_tuser[c];
    string line = $sformatf(
        "%0d %0d %0d %0d %0d %0d %0d",
        port.cycle,
        c,
        user[P+2],
        user[P+1],
        user[P],
        user[P-1:0],
        port.llr_tlast[c]
    );
    for (int n = 0; n < P * LLRS_PER_SYMBOL; n++) begin
      logic signed [LLR_BITS-1:0] llr = port.llr_tdata[c][n*LLR_BITS+:LLR_BITS];
      line = {line, $sformatf(" %0d", llr)};
    end
    return line;
  endfunction

  always @(posedge port.clk) begin
    if (!port.in_reset) begin
      for (int c = 0; c < NSC; c++) begin
        if (sts_fd != 0 && port.sts_tvalid[c]) begin
          $fdisplay(sts_fd, "%s", sts_line(c));
          $fflush(sts_fd);
        end
        if (llr_fd != 0 && port.llr_tvalid[c]) begin
          $fdisplay(llr_fd, "%s", llr_line(c));
          if (port.llr_tlast[c]) $fflush(llr_fd);
        end
      end
    end
  end

  final begin
    if (sts_fd != 0) $fclose(sts_fd);
    if (llr_fd != 0) $fclose(llr_fd);
  end

endmodule
