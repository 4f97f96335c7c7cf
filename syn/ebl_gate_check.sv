// ============================================================================
// ebl_gate_check.sv : known control outputs of the gate netlist
// ============================================================================

module ebl_gate_check #(
    parameter int NF = 33
) (
    input logic          clk,
    input logic          rst_n,
    input logic          rx_ready,
    input logic          rx_np_ready,
    input logic          tx_valid,
    input logic [NF-1:0] flr_done,
    input logic          err_valid,
    input logic          s_axi_arready,
    input logic          s_axi_rvalid,
    input logic          s_axi_awready,
    input logic          s_axi_wready,
    input logic          s_axi_bvalid,
    input logic [NF-1:0] dma_rd_avail,
    input logic [NF-1:0] dma_wr_avail,
    input logic          m_axi_awvalid,
    input logic          m_axi_wvalid,
    input logic          m_axi_bready,
    input logic          m_axi_arvalid,
    input logic          m_axi_rready,
    input logic          irq_ready
);

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  logic [3*NF+16-1:0] control;

  assign control = {
    rx_ready,
    rx_np_ready,
    tx_valid,
    flr_done,
    err_valid,
    s_axi_arready,
    s_axi_rvalid,
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    dma_rd_avail,
    dma_wr_avail,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq_ready
  };

  // ==========================================================================
  // Known after reset
  // ==========================================================================

  // Cycles are counted only once a reset has been seen, so that the count
  // printed at the end proves the check ran out of reset.
  logic        reset_seen = 1'b0;
  int unsigned checked_cycles = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      reset_seen <= 1'b1;
    end else if (reset_seen === 1'b1) begin
      checked_cycles <= checked_cycles + 1;
    end
  end

  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || reset_seen !== 1'b1)
                   !$isunknown(control))
  else $error("control output unknown after reset: %b", control);

  final begin
    $display("EBL_GATE_KNOWN %0d cycles", checked_cycles);
  end

endmodule

bind ebl_hif ebl_gate_check #(
    .NF(`EBL_NUM_VFS + 1)
) u_gate_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_ready     (rx_ready),
    .rx_np_ready  (rx_np_ready),
    .tx_valid     (tx_valid),
    .flr_done     (flr_done),
    .err_valid    (err_valid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wready (s_axi_wready),
    .s_axi_bvalid (s_axi_bvalid),
    .dma_rd_avail (dma_rd_avail),
    .dma_wr_avail (dma_wr_avail),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_rready (m_axi_rready),
    .irq_ready    (irq_ready)
);
