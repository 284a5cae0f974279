// =============================================================================
// osd_demap_db.sv : energy to decibels through the log tables
// =============================================================================

module osd_demap_db
  import osd_pkg::*;
  import osd_demap_log_pkg::*;
#(
    parameter osd_cfg_t    CFG      = OSD_CFG_DEFAULT,
    parameter int unsigned VALUE_W  = 40,
    parameter int unsigned EXP_BIAS = 0
) (
    input  logic               clk,
    input  logic [VALUE_W-1:0] value,
    output logic [  SNR_W-1:0] db
);

  localparam int unsigned EXP_W = $clog2(LOG_EXP_ENTRIES);

  logic [        EXP_W-1:0] exponent;
  // Only the bits below the leading one are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      VALUE_W-1:0] normal;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOG_MANT_BITS-1:0] mantissa;

  // Leading one, zero taken as one
  always_comb begin
    exponent = '0;
    for (int i = 0; i < VALUE_W; i++) begin
      if (value[i]) begin
        exponent = EXP_W'(i);
      end
    end
  end

  assign normal   = value << (VALUE_W - 1 - 32'(exponent));
  assign mantissa = normal[VALUE_W-2-:LOG_MANT_BITS];

  always_ff @(posedge clk) begin
    db <= ETAB[32'(exponent)+EXP_BIAS] + MTAB[mantissa];
  end

  initial begin
    assert (VALUE_W + EXP_BIAS <= LOG_EXP_ENTRIES && VALUE_W > LOG_MANT_BITS)
    else $fatal(1, "value width outside the log table");
    assert (CFG.nsc >= 1)
    else $fatal(1, "bad configuration");
  end

endmodule
