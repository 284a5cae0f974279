// =============================================================================
// osd_top_reduced.sv : smallest build of osd_top for flat checks
// =============================================================================

module osd_top_reduced
  import osd_pkg::*;
#(
  parameter osd_cfg_t CFG = '{nsc: 2, p: 2, ntaps: 7, slot_cycles: 16, lead: 4}
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic                                   psel,
  input  logic                                   penable,
  input  logic                                   pwrite,
  input  logic [APB_ADDR_W-1:0]                  paddr,
  input  logic [APB_DATA_W-1:0]                  pwdata,
  input  logic [APB_DATA_W/8-1:0]                pstrb,
  input  logic [2:0]                             pprot,
  output logic [APB_DATA_W-1:0]                  prdata,
  output logic                                   pready,
  output logic                                   pslverr,
  input  logic [CFG.nsc-1:0]                     in_valid,
  input  osd_in_smp_t [CFG.nsc-1:0][2*CFG.p-1:0] in_x,
  input  osd_in_smp_t [CFG.nsc-1:0][2*CFG.p-1:0] in_y,
  output logic [CFG.nsc-1:0]                     llr_tvalid,
  output logic [CFG.nsc-1:0][CFG.p*8*LLR_W-1:0]  llr_tdata,
  output logic [CFG.nsc-1:0][CFG.p+2:0]          llr_tuser,
  output logic [CFG.nsc-1:0]                     llr_tlast,
  output logic [CFG.nsc-1:0]                     sts_tvalid,
  output osd_status_t [CFG.nsc-1:0]              sts_tdata,
  output logic [CFG.nsc-1:0]                     sts_tlast,
  output logic                                   irq
);

  osd_top #(
    .CFG(CFG)
  ) u_top (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .pwdata    (pwdata),
    .pstrb     (pstrb),
    .pprot     (pprot),
    .prdata    (prdata),
    .pready    (pready),
    .pslverr   (pslverr),
    .in_valid  (in_valid),
    .in_x      (in_x),
    .in_y      (in_y),
    .llr_tvalid(llr_tvalid),
    .llr_tdata (llr_tdata),
    .llr_tuser (llr_tuser),
    .llr_tlast (llr_tlast),
    .sts_tvalid(sts_tvalid),
    .sts_tdata (sts_tdata),
    .sts_tlast (sts_tlast),
    .irq       (irq)
  );

endmodule
