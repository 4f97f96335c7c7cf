// ============================================================================
// ebl_hif.sv : Eboli-HIF host interface top level
// ============================================================================

module ebl_hif
  import ebl_pkg::*;
#(
    parameter int NUM_VFS     = 32,
    parameter int TLB_ENTRIES = 64,
    parameter int NUM_TAGS    = 512,
    parameter int RDBUF_BYTES = 131072,
    // derived, not to be overridden
    parameter int NF       = NUM_VFS + 1,
    parameter int BLK_NUM  = RDBUF_BYTES / BLK_BYTES,
    parameter int BLK_ID_W = $clog2(BLK_NUM)
) (
    input logic clk,
    input logic rst_n,

    // ==========================================================================
    // Controller receive
    // ==========================================================================
    input  logic                    rx_valid,
    output logic                    rx_ready,
    input  logic [        SEGS-1:0] rx_sop,
    input  logic [        SEGS-1:0] rx_eop,
    input  logic [SEGS*DWIDX_W-1:0] rx_last_dw,
    input  logic [  SEGS*HDR_W-1:0] rx_hdr,
    input  logic [ SEGS*FUNC_W-1:0] rx_func,
    input  logic [  SEGS*BAR_W-1:0] rx_bar,
    input  logic [      BEAT_W-1:0] rx_data,
    output logic                    rx_np_ready,

    // ==========================================================================
    // Controller transmit
    // ==========================================================================
    output logic                    tx_valid,
    input  logic                    tx_ready,
    output logic [        SEGS-1:0] tx_sop,
    output logic [        SEGS-1:0] tx_eop,
    output logic [SEGS*DWIDX_W-1:0] tx_last_dw,
    output logic [  SEGS*HDR_W-1:0] tx_hdr,
    output logic [      BEAT_W-1:0] tx_data,

    // ==========================================================================
    // Credit limits
    // ==========================================================================
    input logic [ FC_HDR_W-1:0] fc_ph_limit,
    input logic [FC_DATA_W-1:0] fc_pd_limit,
    input logic [ FC_HDR_W-1:0] fc_nph_limit,
    input logic [FC_DATA_W-1:0] fc_npd_limit,
    input logic [ FC_HDR_W-1:0] fc_cplh_limit,
    input logic [FC_DATA_W-1:0] fc_cpld_limit,
    input logic                 fc_ph_inf,
    input logic                 fc_pd_inf,
    input logic                 fc_nph_inf,
    input logic                 fc_npd_inf,
    input logic                 fc_cplh_inf,
    input logic                 fc_cpld_inf,

    // ==========================================================================
    // Function state and function reset
    // ==========================================================================
    input  logic                link_up,
    input  logic [      NF-1:0] cfg_bme,
    input  logic [    NF*3-1:0] cfg_mps,
    input  logic [    NF*3-1:0] cfg_mrrs,
    input  logic [      NF-1:0] cfg_msix_en,
    input  logic [      NF-1:0] cfg_msix_mask,
    input  logic [NF*RID_W-1:0] cfg_rid,
    input  logic [      NF-1:0] flr_req,
    output logic [      NF-1:0] flr_done,

    // ==========================================================================
    // Error events
    // ==========================================================================
    output logic                  err_valid,
    input  logic                  err_ready,
    output logic [    FUNC_W-1:0] err_func,
    output logic [ERR_CODE_W-1:0] err_code,
    output logic [     HDR_W-1:0] err_hdr,

    // ==========================================================================
    // Engine DMA AXI4 slave
    // ==========================================================================
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    input  logic [   DMA_ID_W-1:0] s_axi_arid,
    input  logic [ DMA_ADDR_W-1:0] s_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic [AXI_BURST_W-1:0] s_axi_arburst,
    input  logic [ DMA_USER_W-1:0] s_axi_aruser,
    output logic                   s_axi_rvalid,
    input  logic                   s_axi_rready,
    output logic [   DMA_ID_W-1:0] s_axi_rid,
    output logic [ DMA_DATA_W-1:0] s_axi_rdata,
    output logic [ AXI_RESP_W-1:0] s_axi_rresp,
    output logic                   s_axi_rlast,
    input  logic                   s_axi_awvalid,
    output logic                   s_axi_awready,
    input  logic [   DMA_ID_W-1:0] s_axi_awid,
    input  logic [ DMA_ADDR_W-1:0] s_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_awsize,
    input  logic [AXI_BURST_W-1:0] s_axi_awburst,
    input  logic [ DMA_USER_W-1:0] s_axi_awuser,
    input  logic                   s_axi_wvalid,
    output logic                   s_axi_wready,
    input  logic [ DMA_DATA_W-1:0] s_axi_wdata,
    input  logic [ DMA_STRB_W-1:0] s_axi_wstrb,
    input  logic                   s_axi_wlast,
    output logic                   s_axi_bvalid,
    input  logic                   s_axi_bready,
    output logic [   DMA_ID_W-1:0] s_axi_bid,
    output logic [ AXI_RESP_W-1:0] s_axi_bresp,
    output logic [         NF-1:0] dma_rd_avail,
    output logic [         NF-1:0] dma_wr_avail,

    // ==========================================================================
    // MMIO AXI4 master
    // ==========================================================================
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [   MM_ID_W-1:0] m_axi_awid,
    output logic [ MM_ADDR_W-1:0] m_axi_awaddr,
    output logic [AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [ MM_USER_W-1:0] m_axi_awuser,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [ MM_DATA_W-1:0] m_axi_wdata,
    output logic [ MM_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [   MM_ID_W-1:0] m_axi_bid,
    input  logic [AXI_RESP_W-1:0] m_axi_bresp,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [   MM_ID_W-1:0] m_axi_arid,
    output logic [ MM_ADDR_W-1:0] m_axi_araddr,
    output logic [AXI_SIZE_W-1:0] m_axi_arsize,
    output logic [ MM_USER_W-1:0] m_axi_aruser,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [   MM_ID_W-1:0] m_axi_rid,
    input  logic [ MM_DATA_W-1:0] m_axi_rdata,
    input  logic [AXI_RESP_W-1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // ==========================================================================
    // Interrupt request
    // ==========================================================================
    input  logic              irq_valid,
    output logic              irq_ready,
    input  logic [FUNC_W-1:0] irq_func,
    input  logic [ VEC_W-1:0] irq_vector
);

  // ==========================================================================
  // Interfaces
  // ==========================================================================

  ebl_ctl_rx_if ctl_rx ();
  ebl_ctl_tx_if ctl_tx ();
  ebl_fc_if fc ();
  ebl_func_if #(.NF(NF)) func ();
  ebl_axi_dma_if #(.NF(NF)) dma_axi ();
  ebl_axi_mmio_if mmio_axi ();
  ebl_irq_if irq_port ();
  ebl_irq_if irq_inval ();

  ebl_hreq_if hreq_rx ();
  ebl_hreq_if hreq_mmio ();
  ebl_cpl_lane_if cpl_lane ();

  ebl_reg_if reg_err ();
  ebl_reg_if reg_dma ();
  ebl_reg_if reg_walk ();
  ebl_reg_if reg_inval ();
  ebl_reg_if reg_tx ();
  ebl_reg_if reg_msix ();

  ebl_err_ev_if err_rx0 ();
  ebl_err_ev_if err_rx1 ();
  ebl_err_ev_if err_mmio ();
  ebl_err_ev_if err_cpl0 ();
  ebl_err_ev_if err_cpl1 ();
  ebl_err_ev_if err_tmo ();

  ebl_tx_src_if #(.NF(NF)) txs_dma_rd ();
  ebl_tx_src_if #(.NF(NF)) txs_dma_wr ();
  ebl_tx_src_if #(.NF(NF)) txs_walk ();
  ebl_tx_src_if #(.NF(NF)) txs_ring ();
  ebl_tx_src_if #(.NF(NF)) txs_inv_wr ();
  ebl_tx_src_if #(.NF(NF)) txs_msix ();
  ebl_tx_cpl_if tx_cpl ();
  ebl_tag_issue_if tag_issue ();

  ebl_xlate_if #(.NF(NF)) xlate ();
  ebl_walk_if #(.NF(NF)) walk ();
  ebl_ctx_if ctx ();
  ebl_inv_if #(.NF(NF)) inv ();
  ebl_fence_if #(.NF(NF)) fence ();
  ebl_itag_if #(.NF(NF)) itag_walk ();
  ebl_itag_if #(.NF(NF)) itag_inval ();
  ebl_icpl_if icpl_walk ();
  ebl_icpl_if icpl_inval ();
  ebl_rdctx_if #(.BLK_ID_W(BLK_ID_W)) rdctx ();
  ebl_fault_if fault ();
  ebl_wr_order_if #(.NF(NF)) wr_order ();

  logic [ACK_UNITS-1:0][NF-1:0] flr_ack;

  // ==========================================================================
  // Flat ports to interfaces
  // ==========================================================================

  // controller receive
  assign ctl_rx.valid                 = rx_valid;
  assign ctl_rx.sop                   = rx_sop;
  assign ctl_rx.eop                   = rx_eop;
  assign ctl_rx.last_dw               = rx_last_dw;
  assign ctl_rx.hdr                   = rx_hdr;
  assign ctl_rx.func                  = rx_func;
  assign ctl_rx.bar                   = rx_bar;
  assign ctl_rx.data                  = rx_data;
  assign rx_ready                     = ctl_rx.ready;
  assign rx_np_ready                  = ctl_rx.np_ready;

  // controller transmit
  assign tx_valid                     = ctl_tx.valid;
  assign tx_sop                       = ctl_tx.sop;
  assign tx_eop                       = ctl_tx.eop;
  assign tx_last_dw                   = ctl_tx.last_dw;
  assign tx_hdr                       = ctl_tx.hdr;
  assign tx_data                      = ctl_tx.data;
  assign ctl_tx.ready                 = tx_ready;

  // credit limits
  assign fc.hdr_limit[FC_POSTED]      = fc_ph_limit;
  assign fc.data_limit[FC_POSTED]     = fc_pd_limit;
  assign fc.hdr_limit[FC_NONPOSTED]   = fc_nph_limit;
  assign fc.data_limit[FC_NONPOSTED]  = fc_npd_limit;
  assign fc.hdr_limit[FC_COMPLETION]  = fc_cplh_limit;
  assign fc.data_limit[FC_COMPLETION] = fc_cpld_limit;
  assign fc.hdr_inf[FC_POSTED]        = fc_ph_inf;
  assign fc.data_inf[FC_POSTED]       = fc_pd_inf;
  assign fc.hdr_inf[FC_NONPOSTED]     = fc_nph_inf;
  assign fc.data_inf[FC_NONPOSTED]    = fc_npd_inf;
  assign fc.hdr_inf[FC_COMPLETION]    = fc_cplh_inf;
  assign fc.data_inf[FC_COMPLETION]   = fc_cpld_inf;

  // engine DMA slave
  assign dma_axi.arvalid              = s_axi_arvalid;
  assign dma_axi.arid                 = s_axi_arid;
  assign dma_axi.araddr               = s_axi_araddr;
  assign dma_axi.arlen                = s_axi_arlen;
  assign dma_axi.arsize               = s_axi_arsize;
  assign dma_axi.arburst              = s_axi_arburst;
  assign dma_axi.aruser               = s_axi_aruser;
  assign s_axi_arready                = dma_axi.arready;
  assign s_axi_rvalid                 = dma_axi.rvalid;
  assign s_axi_rid                    = dma_axi.rid;
  assign s_axi_rdata                  = dma_axi.rdata;
  assign s_axi_rresp                  = dma_axi.rresp;
  assign s_axi_rlast                  = dma_axi.rlast;
  assign dma_axi.rready               = s_axi_rready;
  assign dma_axi.awvalid              = s_axi_awvalid;
  assign dma_axi.awid                 = s_axi_awid;
  assign dma_axi.awaddr               = s_axi_awaddr;
  assign dma_axi.awlen                = s_axi_awlen;
  assign dma_axi.awsize               = s_axi_awsize;
  assign dma_axi.awburst              = s_axi_awburst;
  assign dma_axi.awuser               = s_axi_awuser;
  assign s_axi_awready                = dma_axi.awready;
  assign dma_axi.wvalid               = s_axi_wvalid;
  assign dma_axi.wdata                = s_axi_wdata;
  assign dma_axi.wstrb                = s_axi_wstrb;
  assign dma_axi.wlast                = s_axi_wlast;
  assign s_axi_wready                 = dma_axi.wready;
  assign s_axi_bvalid                 = dma_axi.bvalid;
  assign s_axi_bid                    = dma_axi.bid;
  assign s_axi_bresp                  = dma_axi.bresp;
  assign dma_axi.bready               = s_axi_bready;
  assign dma_rd_avail                 = dma_axi.rd_avail;
  assign dma_wr_avail                 = dma_axi.wr_avail;

  // MMIO master
  assign m_axi_awvalid                = mmio_axi.awvalid;
  assign m_axi_awid                   = mmio_axi.awid;
  assign m_axi_awaddr                 = mmio_axi.awaddr;
  assign m_axi_awsize                 = mmio_axi.awsize;
  assign m_axi_awuser                 = mmio_axi.awuser;
  assign mmio_axi.awready             = m_axi_awready;
  assign m_axi_wvalid                 = mmio_axi.wvalid;
  assign m_axi_wdata                  = mmio_axi.wdata;
  assign m_axi_wstrb                  = mmio_axi.wstrb;
  assign m_axi_wlast                  = mmio_axi.wlast;
  assign mmio_axi.wready              = m_axi_wready;
  assign mmio_axi.bvalid              = m_axi_bvalid;
  assign mmio_axi.bid                 = m_axi_bid;
  assign mmio_axi.bresp               = m_axi_bresp;
  assign m_axi_bready                 = mmio_axi.bready;
  assign m_axi_arvalid                = mmio_axi.arvalid;
  assign m_axi_arid                   = mmio_axi.arid;
  assign m_axi_araddr                 = mmio_axi.araddr;
  assign m_axi_arsize                 = mmio_axi.arsize;
  assign m_axi_aruser                 = mmio_axi.aruser;
  assign mmio_axi.arready             = m_axi_arready;
  assign mmio_axi.rvalid              = m_axi_rvalid;
  assign mmio_axi.rid                 = m_axi_rid;
  assign mmio_axi.rdata               = m_axi_rdata;
  assign mmio_axi.rresp               = m_axi_rresp;
  assign mmio_axi.rlast               = m_axi_rlast;
  assign m_axi_rready                 = mmio_axi.rready;

  // interrupt request
  assign irq_port.valid               = irq_valid;
  assign irq_port.func                = irq_func;
  assign irq_port.vector              = irq_vector;
  assign irq_ready                    = irq_port.ready;

  // ==========================================================================
  // Receive parser and checker
  // ==========================================================================

  ebl_rx_parser #(
      .NF(NF)
  ) u_rx_parser (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_rx.parser),
      .func (func.unit),
      .hreq (hreq_rx.src),
      .cpl  (cpl_lane.src),
      .err0 (err_rx0.src),
      .err1 (err_rx1.src)
  );

  // ==========================================================================
  // Function and BAR manager
  // ==========================================================================

  ebl_func_mgr #(
      .NF     (NF),
      .NUM_VFS(NUM_VFS)
  ) u_func_mgr (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_up      (link_up),
      .cfg_bme      (cfg_bme),
      .cfg_mps      (cfg_mps),
      .cfg_mrrs     (cfg_mrrs),
      .cfg_msix_en  (cfg_msix_en),
      .cfg_msix_mask(cfg_msix_mask),
      .cfg_rid      (cfg_rid),
      .flr_req      (flr_req),
      .flr_done     (flr_done),
      .flr_ack      (flr_ack),
      .func         (func.mgr),
      .hreq_in      (hreq_rx.dst),
      .hreq_out     (hreq_mmio.src)
  );

  // ==========================================================================
  // MMIO target and doorbells
  // ==========================================================================

  ebl_mmio #(
      .NF     (NF),
      .NUM_VFS(NUM_VFS)
  ) u_mmio (
      .clk      (clk),
      .rst_n    (rst_n),
      .func     (func.unit),
      .flr_ack  (flr_ack[ACK_MMIO]),
      .hreq     (hreq_mmio.dst),
      .axi      (mmio_axi.mst),
      .cpl      (tx_cpl.src),
      .reg_err  (reg_err.host),
      .reg_dma  (reg_dma.host),
      .reg_walk (reg_walk.host),
      .reg_inval(reg_inval.host),
      .reg_tx   (reg_tx.host),
      .reg_msix (reg_msix.host),
      .err      (err_mmio.src)
  );

  // ==========================================================================
  // MSI-X unit
  // ==========================================================================

  ebl_msix #(
      .NF(NF)
  ) u_msix (
      .clk      (clk),
      .rst_n    (rst_n),
      .func     (func.unit),
      .flr_ack  (flr_ack[ACK_MSIX]),
      .regs     (reg_msix.dev),
      .irq_port (irq_port.dst),
      .irq_inval(irq_inval.dst),
      .wr_order (wr_order.gate),
      .tx       (txs_msix.src)
  );

  // ==========================================================================
  // Error logger
  // ==========================================================================

  ebl_err_log #(
      .NF(NF)
  ) u_err_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .func     (func.unit),
      .flr_ack  (flr_ack[ACK_ERR]),
      .regs     (reg_err.dev),
      .ev_rx0   (err_rx0.dst),
      .ev_rx1   (err_rx1.dst),
      .ev_mmio  (err_mmio.dst),
      .ev_cpl0  (err_cpl0.dst),
      .ev_cpl1  (err_cpl1.dst),
      .ev_tmo   (err_tmo.dst),
      .err_valid(err_valid),
      .err_ready(err_ready),
      .err_func (err_func),
      .err_code (err_code),
      .err_hdr  (err_hdr)
  );

  // ==========================================================================
  // DMA requester and tag manager
  // ==========================================================================

  ebl_dma_req #(
      .NF         (NF),
      .NUM_VFS    (NUM_VFS),
      .NUM_TAGS   (NUM_TAGS),
      .RDBUF_BYTES(RDBUF_BYTES),
      .BLK_ID_W   (BLK_ID_W)
  ) u_dma_req (
      .clk       (clk),
      .rst_n     (rst_n),
      .func      (func.unit),
      .flr_ack   (flr_ack[ACK_DMA]),
      .axi       (dma_axi.req),
      .regs      (reg_dma.dev),
      .xlate     (xlate.req),
      .rdctx     (rdctx.mgr),
      .tx_rd     (txs_dma_rd.src),
      .tx_wr     (txs_dma_wr.src),
      .tag_issue (tag_issue.mgr),
      .itag_walk (itag_walk.mgr),
      .itag_inval(itag_inval.mgr),
      .inv       (inv.dst),
      .fence     (fence.dma),
      .fault     (fault.src),
      .wr_order  (wr_order.dma)
  );

  // ==========================================================================
  // Completion reassembly buffer
  // ==========================================================================

  ebl_cpl_buf #(
      .NF         (NF),
      .NUM_TAGS   (NUM_TAGS),
      .RDBUF_BYTES(RDBUF_BYTES),
      .BLK_ID_W   (BLK_ID_W)
  ) u_cpl_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .func      (func.unit),
      .flr_ack   (flr_ack[ACK_CPL]),
      .cpl       (cpl_lane.dst),
      .rdctx     (rdctx.buffer),
      .axi_r     (dma_axi.rd_chan),
      .icpl_walk (icpl_walk.src),
      .icpl_inval(icpl_inval.src),
      .err0      (err_cpl0.src),
      .err1      (err_cpl1.src),
      .err_tmo   (err_tmo.src)
  );

  // ==========================================================================
  // TLB
  // ==========================================================================

  ebl_tlb #(
      .NF         (NF),
      .TLB_ENTRIES(TLB_ENTRIES)
  ) u_tlb (
      .clk    (clk),
      .rst_n  (rst_n),
      .func   (func.unit),
      .flr_ack(flr_ack[ACK_TLB]),
      .xlate  (xlate.tlb),
      .walk   (walk.tlb),
      .inv    (inv.dst)
  );

  // ==========================================================================
  // Context cache
  // ==========================================================================

  ebl_ctx_cache #(
      .NF(NF)
  ) u_ctx_cache (
      .clk    (clk),
      .rst_n  (rst_n),
      .func   (func.unit),
      .flr_ack(flr_ack[ACK_CTX]),
      .ctx    (ctx.cache),
      .inv    (inv.dst)
  );

  // ==========================================================================
  // Table walker
  // ==========================================================================

  ebl_walker #(
      .NF(NF)
  ) u_walker (
      .clk    (clk),
      .rst_n  (rst_n),
      .func   (func.unit),
      .flr_ack(flr_ack[ACK_WALK]),
      .regs   (reg_walk.dev),
      .walk   (walk.walker),
      .ctx    (ctx.walker),
      .itag   (itag_walk.user),
      .icpl   (icpl_walk.dst),
      .tx     (txs_walk.src),
      .inv    (inv.dst)
  );

  // ==========================================================================
  // Invalidation and fault unit
  // ==========================================================================

  ebl_inval #(
      .NF(NF)
  ) u_inval (
      .clk     (clk),
      .rst_n   (rst_n),
      .func    (func.unit),
      .flr_ack (flr_ack[ACK_INVAL]),
      .regs    (reg_inval.dev),
      .itag    (itag_inval.user),
      .icpl    (icpl_inval.dst),
      .tx_ring (txs_ring.src),
      .tx_wr   (txs_inv_wr.src),
      .inv     (inv.src),
      .fence   (fence.inval),
      .fault   (fault.dst),
      .wr_order(wr_order.gate),
      .irq     (irq_inval.src)
  );

  // ==========================================================================
  // Transmit arbiter and packer
  // ==========================================================================

  ebl_tx_arb #(
      .NF(NF)
  ) u_tx_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_up   (link_up),
      .func      (func.unit),
      .flr_ack   (flr_ack[ACK_TX]),
      .ctl       (ctl_tx.packer),
      .fc        (fc.arb),
      .regs      (reg_tx.dev),
      .src_dma_rd(txs_dma_rd.arb),
      .src_dma_wr(txs_dma_wr.arb),
      .src_walk  (txs_walk.arb),
      .src_ring  (txs_ring.arb),
      .src_inv_wr(txs_inv_wr.arb),
      .src_msix  (txs_msix.arb),
      .cpl       (tx_cpl.arb),
      .tag_issue (tag_issue.arb)
  );

endmodule
