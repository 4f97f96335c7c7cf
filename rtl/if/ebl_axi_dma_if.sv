// ============================================================================
// ebl_axi_dma_if.sv : engine DMA AXI4 slave channels
// ============================================================================

interface ebl_axi_dma_if #(
    parameter int NF = 33
);
  import ebl_pkg::*;

  // read address
  logic                   arvalid;
  logic                   arready;
  logic [   DMA_ID_W-1:0] arid;
  logic [ DMA_ADDR_W-1:0] araddr;
  logic [  AXI_LEN_W-1:0] arlen;
  logic [ AXI_SIZE_W-1:0] arsize;
  logic [AXI_BURST_W-1:0] arburst;
  logic [ DMA_USER_W-1:0] aruser;

  // read data
  logic                   rvalid;
  logic                   rready;
  logic [   DMA_ID_W-1:0] rid;
  logic [ DMA_DATA_W-1:0] rdata;
  logic [ AXI_RESP_W-1:0] rresp;
  logic                   rlast;

  // write address
  logic                   awvalid;
  logic                   awready;
  logic [   DMA_ID_W-1:0] awid;
  logic [ DMA_ADDR_W-1:0] awaddr;
  logic [  AXI_LEN_W-1:0] awlen;
  logic [ AXI_SIZE_W-1:0] awsize;
  logic [AXI_BURST_W-1:0] awburst;
  logic [ DMA_USER_W-1:0] awuser;

  // write data
  logic                   wvalid;
  logic                   wready;
  logic [ DMA_DATA_W-1:0] wdata;
  logic [ DMA_STRB_W-1:0] wstrb;
  logic                   wlast;

  // write response
  logic                   bvalid;
  logic                   bready;
  logic [   DMA_ID_W-1:0] bid;
  logic [ AXI_RESP_W-1:0] bresp;

  // availability per function
  logic [         NF-1:0] rd_avail;
  logic [         NF-1:0] wr_avail;

  modport req(
      input arvalid,
      output arready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input aruser,
      input awvalid,
      output awready,
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awuser,
      input wvalid,
      output wready,
      input wdata,
      input wstrb,
      input wlast,
      output bvalid,
      input bready,
      output bid,
      output bresp,
      output rd_avail,
      output wr_avail
  );

  modport rd_chan(
      output rvalid,
      input rready,
      output rid,
      output rdata,
      output rresp,
      output rlast
  );
endinterface
