// ============================================================================
// ebl_axi_mmio_if.sv : MMIO AXI4 master channels
// ============================================================================

interface ebl_axi_mmio_if;
  import ebl_pkg::*;

  logic                  awvalid;
  logic                  awready;
  logic [   MM_ID_W-1:0] awid;
  logic [ MM_ADDR_W-1:0] awaddr;
  logic [AXI_SIZE_W-1:0] awsize;
  logic [ MM_USER_W-1:0] awuser;
  logic                  wvalid;
  logic                  wready;
  logic [ MM_DATA_W-1:0] wdata;
  logic [ MM_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [   MM_ID_W-1:0] bid;
  logic [AXI_RESP_W-1:0] bresp;
  logic                  arvalid;
  logic                  arready;
  logic [   MM_ID_W-1:0] arid;
  logic [ MM_ADDR_W-1:0] araddr;
  logic [AXI_SIZE_W-1:0] arsize;
  logic [ MM_USER_W-1:0] aruser;
  logic                  rvalid;
  logic                  rready;
  logic [   MM_ID_W-1:0] rid;
  logic [ MM_DATA_W-1:0] rdata;
  logic [AXI_RESP_W-1:0] rresp;
  logic                  rlast;

  modport mst(
      output awvalid,
      input awready,
      output awid,
      output awaddr,
      output awsize,
      output awuser,
      output wvalid,
      input wready,
      output wdata,
      output wstrb,
      output wlast,
      input bvalid,
      output bready,
      input bid,
      input bresp,
      output arvalid,
      input arready,
      output arid,
      output araddr,
      output arsize,
      output aruser,
      input rvalid,
      output rready,
      input rid,
      input rdata,
      input rresp,
      input rlast
  );
endinterface
