// ============================================================================
// ebl_mmio_regbus.sv : register bus fan-out to the units
// ============================================================================

module ebl_mmio_regbus
  import ebl_pkg::*;
#(
    parameter int BUS_SLOTS = 1 << $bits(ebl_reg_unit_e)
) (
    input  logic           [ BUS_SLOTS-1:0]           req_valid,
    input  logic                                      req_write,
    input  logic           [    FUNC_W-1:0]           req_func,
    input  logic           [REG_ADDR_W-1:0]           req_addr,
    input  logic           [      DW_W-1:0]           req_wdata,
    input  logic           [      BE_W-1:0]           req_be,
    output logic           [ BUS_SLOTS-1:0]           bus_ready,
    output logic           [ BUS_SLOTS-1:0]           bus_rsp,
    output logic           [ BUS_SLOTS-1:0][DW_W-1:0] bus_rdata,
    output logic           [ BUS_SLOTS-1:0]           bus_err,
           ebl_reg_if.host                            reg_err,
           ebl_reg_if.host                            reg_dma,
           ebl_reg_if.host                            reg_walk,
           ebl_reg_if.host                            reg_inval,
           ebl_reg_if.host                            reg_tx,
           ebl_reg_if.host                            reg_msix
);

  // ==========================================================================
  // Requests
  // ==========================================================================

  assign reg_err.req_valid   = req_valid[REG_UNIT_ERR];
  assign reg_dma.req_valid   = req_valid[REG_UNIT_DMA];
  assign reg_walk.req_valid  = req_valid[REG_UNIT_WALK];
  assign reg_inval.req_valid = req_valid[REG_UNIT_INVAL];
  assign reg_tx.req_valid    = req_valid[REG_UNIT_TX];
  assign reg_msix.req_valid  = req_valid[REG_UNIT_MSIX];

  assign reg_err.req_write   = req_write;
  assign reg_err.req_func    = req_func;
  assign reg_err.req_addr    = req_addr;
  assign reg_err.req_wdata   = req_wdata;
  assign reg_err.req_be      = req_be;
  assign reg_dma.req_write   = req_write;
  assign reg_dma.req_func    = req_func;
  assign reg_dma.req_addr    = req_addr;
  assign reg_dma.req_wdata   = req_wdata;
  assign reg_dma.req_be      = req_be;
  assign reg_walk.req_write  = req_write;
  assign reg_walk.req_func   = req_func;
  assign reg_walk.req_addr   = req_addr;
  assign reg_walk.req_wdata  = req_wdata;
  assign reg_walk.req_be     = req_be;
  assign reg_inval.req_write = req_write;
  assign reg_inval.req_func  = req_func;
  assign reg_inval.req_addr  = req_addr;
  assign reg_inval.req_wdata = req_wdata;
  assign reg_inval.req_be    = req_be;
  assign reg_tx.req_write    = req_write;
  assign reg_tx.req_func     = req_func;
  assign reg_tx.req_addr     = req_addr;
  assign reg_tx.req_wdata    = req_wdata;
  assign reg_tx.req_be       = req_be;
  assign reg_msix.req_write  = req_write;
  assign reg_msix.req_func   = req_func;
  assign reg_msix.req_addr   = req_addr;
  assign reg_msix.req_wdata  = req_wdata;
  assign reg_msix.req_be     = req_be;

  // ==========================================================================
  // Responses
  // ==========================================================================

  always_comb begin
    bus_ready                 = '0;
    bus_rsp                   = '0;
    bus_rdata                 = '0;
    bus_err                   = '0;

    bus_ready[REG_UNIT_ERR]   = reg_err.req_ready;
    bus_ready[REG_UNIT_DMA]   = reg_dma.req_ready;
    bus_ready[REG_UNIT_WALK]  = reg_walk.req_ready;
    bus_ready[REG_UNIT_INVAL] = reg_inval.req_ready;
    bus_ready[REG_UNIT_TX]    = reg_tx.req_ready;
    bus_ready[REG_UNIT_MSIX]  = reg_msix.req_ready;

    bus_rsp[REG_UNIT_ERR]     = reg_err.rsp_valid;
    bus_rsp[REG_UNIT_DMA]     = reg_dma.rsp_valid;
    bus_rsp[REG_UNIT_WALK]    = reg_walk.rsp_valid;
    bus_rsp[REG_UNIT_INVAL]   = reg_inval.rsp_valid;
    bus_rsp[REG_UNIT_TX]      = reg_tx.rsp_valid;
    bus_rsp[REG_UNIT_MSIX]    = reg_msix.rsp_valid;

    bus_rdata[REG_UNIT_ERR]   = reg_err.rsp_rdata;
    bus_rdata[REG_UNIT_DMA]   = reg_dma.rsp_rdata;
    bus_rdata[REG_UNIT_WALK]  = reg_walk.rsp_rdata;
    bus_rdata[REG_UNIT_INVAL] = reg_inval.rsp_rdata;
    bus_rdata[REG_UNIT_TX]    = reg_tx.rsp_rdata;
    bus_rdata[REG_UNIT_MSIX]  = reg_msix.rsp_rdata;

    bus_err[REG_UNIT_ERR]     = reg_err.rsp_err;
    bus_err[REG_UNIT_DMA]     = reg_dma.rsp_err;
    bus_err[REG_UNIT_WALK]    = reg_walk.rsp_err;
    bus_err[REG_UNIT_INVAL]   = reg_inval.rsp_err;
    bus_err[REG_UNIT_TX]      = reg_tx.rsp_err;
    bus_err[REG_UNIT_MSIX]    = reg_msix.rsp_err;
  end

  // The MMIO slot is served locally and the last slot names no unit.
  logic unused_slots;
  assign unused_slots = req_valid[REG_UNIT_MMIO] ^ req_valid[REG_UNIT_NONE];

endmodule
