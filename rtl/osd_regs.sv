// =============================================================================
// osd_regs.sv : APB4 registers, shadow sets and interrupts
// =============================================================================

module osd_regs
  import osd_pkg::*;
#(
  parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
  input  logic                         clk,
  input  logic                         rst_n,

  // APB4
  input  logic                         psel,
  input  logic                         penable,
  input  logic                         pwrite,
  input  logic [APB_ADDR_W-1:0]        paddr,
  input  logic [APB_DATA_W-1:0]        pwdata,
  input  logic [APB_DATA_W/8-1:0]      pstrb,
  input  logic [2:0]                   pprot,
  output logic [APB_DATA_W-1:0]        prdata,
  output logic                         pready,
  output logic                         pslverr,

  // Control sets
  output osd_glb_cfg_t                 glb_cfg,
  output osd_ctx_cfg_t [CFG.nsc-1:0]   ctx_cfg,
  output logic [CFG.nsc-1:0]           cfg_epoch,
  output logic [CFG.nsc-1:0]           reset_req,
  input  logic                         table_take,

  // Status
  input  osd_lane_evt_t [CFG.nsc-1:0]  evt,
  input  osd_ctx_sts_t [CFG.nsc-1:0]   sts,

  output logic                         irq
);

endmodule
