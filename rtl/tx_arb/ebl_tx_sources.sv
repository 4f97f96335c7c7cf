// ============================================================================
// ebl_tx_sources.sv : source ports of the transmit arbiter as arrays
// ============================================================================

module ebl_tx_sources
  import ebl_pkg::*;
#(
    parameter int NF = 33
) (
    ebl_tx_src_if.arb src_dma_rd,
    ebl_tx_src_if.arb src_dma_wr,
    ebl_tx_src_if.arb src_walk,
    ebl_tx_src_if.arb src_ring,
    ebl_tx_src_if.arb src_inv_wr,
    ebl_tx_src_if.arb src_msix,

    // requests and payload
    output logic [TX_SOURCES-1:0][      NF-1:0] rdy,
    output logic [TX_SOURCES-1:0]               req_valid,
    output logic [TX_SOURCES-1:0]               req_write,
    output logic [TX_SOURCES-1:0][  FUNC_W-1:0] req_func,
    output logic [TX_SOURCES-1:0][    PA_W-1:0] req_addr,
    output logic [TX_SOURCES-1:0][   LEN_W-1:0] req_len,
    output logic [TX_SOURCES-1:0][    BE_W-1:0] req_first_be,
    output logic [TX_SOURCES-1:0][    BE_W-1:0] req_last_be,
    output logic [TX_SOURCES-1:0][   TAG_W-1:0] req_tag,
    output logic [TX_SOURCES-1:0]               req_ns,
    output logic [TX_SOURCES-1:0][COOKIE_W-1:0] req_cookie,
    output logic [TX_SOURCES-1:0]               data_valid,
    output logic [TX_SOURCES-1:0][  BEAT_W-1:0] data,
    output logic [TX_SOURCES-1:0]               data_last,

    // grants, handshakes and header acceptance
    input logic [TX_SOURCES-1:0]               gnt,
    input logic [    FUNC_W-1:0]               gnt_func,
    input logic [TX_SOURCES-1:0]               req_ready,
    input logic [TX_SOURCES-1:0]               data_ready,
    input logic [TX_SOURCES-1:0][    SEGS-1:0] done,
    input logic [      SEGS-1:0]               done_lost,
    input logic [      SEGS-1:0][COOKIE_W-1:0] done_cookie
);

  // gathered from the sources
  assign rdy[TXS_DMA_RD] = src_dma_rd.rdy;
  assign rdy[TXS_DMA_WR] = src_dma_wr.rdy;
  assign rdy[TXS_WALK]   = src_walk.rdy;
  assign rdy[TXS_RING]   = src_ring.rdy;
  assign rdy[TXS_INV_WR] = src_inv_wr.rdy;
  assign rdy[TXS_MSIX]   = src_msix.rdy;


  assign req_valid = {
    src_msix.req_valid,
    src_inv_wr.req_valid,
    src_ring.req_valid,
    src_walk.req_valid,
    src_dma_wr.req_valid,
    src_dma_rd.req_valid
  };
  assign req_write = {
    src_msix.req_write,
    src_inv_wr.req_write,
    src_ring.req_write,
    src_walk.req_write,
    src_dma_wr.req_write,
    src_dma_rd.req_write
  };
  assign req_func = {
    src_msix.req_func,
    src_inv_wr.req_func,
    src_ring.req_func,
    src_walk.req_func,
    src_dma_wr.req_func,
    src_dma_rd.req_func
  };
  assign req_addr = {
    src_msix.req_addr,
    src_inv_wr.req_addr,
    src_ring.req_addr,
    src_walk.req_addr,
    src_dma_wr.req_addr,
    src_dma_rd.req_addr
  };
  assign req_len = {
    src_msix.req_len,
    src_inv_wr.req_len,
    src_ring.req_len,
    src_walk.req_len,
    src_dma_wr.req_len,
    src_dma_rd.req_len
  };
  assign req_first_be = {
    src_msix.req_first_be,
    src_inv_wr.req_first_be,
    src_ring.req_first_be,
    src_walk.req_first_be,
    src_dma_wr.req_first_be,
    src_dma_rd.req_first_be
  };
  assign req_last_be = {
    src_msix.req_last_be,
    src_inv_wr.req_last_be,
    src_ring.req_last_be,
    src_walk.req_last_be,
    src_dma_wr.req_last_be,
    src_dma_rd.req_last_be
  };
  assign req_tag = {
    src_msix.req_tag,
    src_inv_wr.req_tag,
    src_ring.req_tag,
    src_walk.req_tag,
    src_dma_wr.req_tag,
    src_dma_rd.req_tag
  };
  assign req_ns = {
    src_msix.req_ns,
    src_inv_wr.req_ns,
    src_ring.req_ns,
    src_walk.req_ns,
    src_dma_wr.req_ns,
    src_dma_rd.req_ns
  };
  assign req_cookie = {
    src_msix.req_cookie,
    src_inv_wr.req_cookie,
    src_ring.req_cookie,
    src_walk.req_cookie,
    src_dma_wr.req_cookie,
    src_dma_rd.req_cookie
  };
  assign data_valid = {
    src_msix.data_valid,
    src_inv_wr.data_valid,
    src_ring.data_valid,
    src_walk.data_valid,
    src_dma_wr.data_valid,
    src_dma_rd.data_valid
  };
  assign data = {
    src_msix.data, src_inv_wr.data, src_ring.data, src_walk.data, src_dma_wr.data, src_dma_rd.data
  };
  assign data_last = {
    src_msix.data_last,
    src_inv_wr.data_last,
    src_ring.data_last,
    src_walk.data_last,
    src_dma_wr.data_last,
    src_dma_rd.data_last
  };

  // returned to the sources
  assign src_dma_rd.gnt = gnt[TXS_DMA_RD];
  assign src_dma_wr.gnt = gnt[TXS_DMA_WR];
  assign src_walk.gnt   = gnt[TXS_WALK];
  assign src_ring.gnt   = gnt[TXS_RING];
  assign src_inv_wr.gnt = gnt[TXS_INV_WR];
  assign src_msix.gnt   = gnt[TXS_MSIX];

  assign src_dma_rd.gnt_func = gnt_func;
  assign src_dma_wr.gnt_func = gnt_func;
  assign src_walk.gnt_func   = gnt_func;
  assign src_ring.gnt_func   = gnt_func;
  assign src_inv_wr.gnt_func = gnt_func;
  assign src_msix.gnt_func   = gnt_func;

  assign src_dma_rd.req_ready = req_ready[TXS_DMA_RD];
  assign src_dma_wr.req_ready = req_ready[TXS_DMA_WR];
  assign src_walk.req_ready   = req_ready[TXS_WALK];
  assign src_ring.req_ready   = req_ready[TXS_RING];
  assign src_inv_wr.req_ready = req_ready[TXS_INV_WR];
  assign src_msix.req_ready   = req_ready[TXS_MSIX];

  assign src_dma_rd.data_ready = data_ready[TXS_DMA_RD];
  assign src_dma_wr.data_ready = data_ready[TXS_DMA_WR];
  assign src_walk.data_ready   = data_ready[TXS_WALK];
  assign src_ring.data_ready   = data_ready[TXS_RING];
  assign src_inv_wr.data_ready = data_ready[TXS_INV_WR];
  assign src_msix.data_ready   = data_ready[TXS_MSIX];

  assign src_dma_rd.done = done[TXS_DMA_RD];
  assign src_dma_wr.done = done[TXS_DMA_WR];
  assign src_walk.done   = done[TXS_WALK];
  assign src_ring.done   = done[TXS_RING];
  assign src_inv_wr.done = done[TXS_INV_WR];
  assign src_msix.done   = done[TXS_MSIX];

  assign src_dma_rd.done_cookie = done_cookie;
  assign src_dma_wr.done_cookie = done_cookie;
  assign src_walk.done_cookie   = done_cookie;
  assign src_ring.done_cookie   = done_cookie;
  assign src_inv_wr.done_cookie = done_cookie;
  assign src_msix.done_cookie   = done_cookie;

  assign src_dma_rd.done_lost = done_lost;
  assign src_dma_wr.done_lost = done_lost;
  assign src_walk.done_lost   = done_lost;
  assign src_ring.done_lost   = done_lost;
  assign src_inv_wr.done_lost = done_lost;
  assign src_msix.done_lost   = done_lost;

endmodule
