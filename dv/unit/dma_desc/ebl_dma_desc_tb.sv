// ============================================================================
// ebl_dma_desc_tb.sv : hits that land on heads taken untranslated
// ============================================================================

module ebl_dma_desc_tb
  import ebl_pkg::*;
#(
    parameter int FUNC = 0
);

  localparam int NF = 33;
  localparam int NUM_TAGS = 512;
  localparam int RDBUF_BYTES = 131072;
  localparam int BLK_NUM = RDBUF_BYTES / BLK_BYTES;
  localparam int BLK_ID_W = $clog2(BLK_NUM);
  localparam int WATCHDOG = 20000;
  localparam int TIMEOUT_CYCLES = 32'h2000;
  localparam int SETTLE = 64;

  logic clk;
  logic rst_n;
  int   cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ==========================================================================
  // Interfaces and unit
  // ==========================================================================

  ebl_func_if #(.NF(NF)) func ();
  ebl_axi_dma_if #(.NF(NF)) axi ();
  ebl_reg_if regs ();
  ebl_xlate_if #(.NF(NF)) xlate ();
  ebl_rdctx_if #(.BLK_ID_W(BLK_ID_W)) rdctx ();
  ebl_tx_src_if #(.NF(NF)) tx_rd ();
  ebl_tx_src_if #(.NF(NF)) tx_wr ();
  ebl_tag_issue_if tag_issue ();
  ebl_itag_if #(.NF(NF)) itag_walk ();
  ebl_itag_if #(.NF(NF)) itag_inval ();
  ebl_inv_if #(.NF(NF)) inv ();
  ebl_fence_if #(.NF(NF)) fence ();
  ebl_fault_if fault ();
  ebl_wr_order_if #(.NF(NF)) wr_order ();
  logic [NF-1:0] flr_ack;

  ebl_dma_req #(
      .NF         (NF),
      .NUM_VFS    (NF - 1),
      .NUM_TAGS   (NUM_TAGS),
      .RDBUF_BYTES(RDBUF_BYTES),
      .BLK_ID_W   (BLK_ID_W)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .func      (func),
      .flr_ack   (flr_ack),
      .axi       (axi),
      .regs      (regs),
      .xlate     (xlate),
      .rdctx     (rdctx),
      .tx_rd     (tx_rd),
      .tx_wr     (tx_wr),
      .tag_issue (tag_issue),
      .itag_walk (itag_walk),
      .itag_inval(itag_inval),
      .inv       (inv),
      .fence     (fence),
      .fault     (fault),
      .wr_order  (wr_order)
  );

  // ==========================================================================
  // Quiet ports
  // ==========================================================================

  initial begin
    func.link_up   = 1'b1;
    func.bme       = '1;
    func.quiesce   = '0;
    func.msix_en   = '0;
    func.msix_mask = '0;
    for (int f = 0; f < NF; f++) begin
      func.mps[f]  = 3'd1;
      func.mrrs[f] = 3'd2;
      func.rid[f]  = RID_W'(f);
    end

    axi.awvalid              = 1'b0;
    axi.awid                 = '0;
    axi.awaddr               = '0;
    axi.awlen                = '0;
    axi.awsize               = 3'd7;
    axi.awburst              = 2'b01;
    axi.awuser               = '0;
    axi.wvalid               = 1'b0;
    axi.wdata                = '0;
    axi.wstrb                = '0;
    axi.wlast                = 1'b0;
    axi.bready               = 1'b1;
    axi.rready               = 1'b1;

    rdctx.release_valid      = '0;
    rdctx.release_tag        = '0;
    rdctx.release_quarantine = '0;
    rdctx.free_valid         = '0;
    rdctx.free_block         = '0;
    rdctx.slot_free_valid    = 1'b0;
    rdctx.slot_free          = '0;

    tx_wr.gnt                = 1'b0;
    tx_wr.gnt_func           = '0;
    tx_wr.req_ready          = 1'b1;
    tx_wr.data_ready         = 1'b1;
    tx_wr.done               = '0;
    tx_wr.done_cookie        = '0;
    tx_rd.data_ready         = 1'b1;
    tx_rd.done               = '0;
    tx_rd.done_cookie        = '0;
    tag_issue.valid          = '0;
    tag_issue.tag            = '0;

    itag_walk.req_valid      = 1'b0;
    itag_walk.req_prefetch   = 1'b0;
    itag_walk.req_func       = '0;
    itag_walk.req_addr       = '0;
    itag_walk.drop_valid     = 1'b0;
    itag_walk.drop_tag       = '0;
    itag_inval.req_valid     = 1'b0;
    itag_inval.req_prefetch  = 1'b0;
    itag_inval.req_func      = '0;
    itag_inval.req_addr      = '0;
    itag_inval.drop_valid    = 1'b0;
    itag_inval.drop_tag      = '0;

    inv.valid                = 1'b0;
    inv.kind                 = ebl_inv_kind_e'(0);
    inv.func                 = '0;
    inv.pasid                = '0;
    inv.vpn                  = '0;
    inv.order                = '0;
    inv.epoch                = '0;
    fault.ready              = 1'b1;
    xlate.miss_full          = '0;
  end

  // ==========================================================================
  // Translation: lane 0 parks every lookup, lane 1 is driven by the cases
  // ==========================================================================

  logic [       1:0]             look_valid;
  logic [       1:0][DESC_W-1:0] look_desc;
  logic [DESC_W-1:0]             parked_desc;
  logic                          lane1_valid;
  logic                          lane1_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_valid <= '0;
    end else begin
      look_valid <= {look_valid[0], xlate.req_valid};
    end
    look_desc <= {look_desc[0], xlate.req_desc};
    if (xlate.req_valid) begin
      parked_desc <= xlate.req_desc;
    end
  end

  always_comb begin
    xlate.rsp_valid  = {lane1_valid, look_valid[1]};
    xlate.rsp_desc   = {parked_desc, look_desc[1]};
    xlate.rsp_status = {XLATE_HIT, XLATE_PARK};
    xlate.rsp_pfn    = {PFN_W'(48'h5_6789), PFN_W'(0)};
    xlate.rsp_ns     = '0;
    xlate.rsp_fault  = {FLT_NONE, FLT_NONE};
    xlate.rsp_epoch  = {lane1_epoch, 1'b0};
  end

  // ==========================================================================
  // Transmit arbiter: a grant every cycle that the source is ready
  // ==========================================================================

  always_comb begin
    tx_rd.gnt      = 1'b0;
    tx_rd.gnt_func = '0;
    for (int f = NF - 1; f >= 0; f--) begin
      if (tx_rd.rdy[f]) begin
        tx_rd.gnt      = 1'b1;
        tx_rd.gnt_func = FUNC_W'(f);
      end
    end
  end

  assign tx_rd.req_ready = 1'b1;

  // ==========================================================================
  // Register writes
  // ==========================================================================

  task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] value);
    regs.req_valid <= 1'b1;
    regs.req_write <= 1'b1;
    regs.req_func  <= '0;
    regs.req_addr  <= addr;
    regs.req_wdata <= value;
    regs.req_be    <= 4'hF;
    @(posedge clk);
    regs.req_valid <= 1'b0;
    @(posedge clk);
    if (regs.rsp_err) begin
      fail($sformatf("register write 0x%0h refused", addr));
    end
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  int errors = 0;
  int slverrs = 0;

  function automatic void fail(input string reason);
    $display("EBL_TEST_FAIL %s (cycle %0d)", reason, cycle);
    errors++;
  endfunction

  // the buffer is told to answer a read SLVERR by an arm with the error flag
  always @(posedge clk) begin
    if (rst_n && rdctx.arm_valid) begin
      if (rdctx.arm_error) begin
        slverrs <= slverrs + 1;
      end else begin
        fail($sformatf("slot %0d armed with %0d chunks", rdctx.arm_slot, rdctx.arm_chunks));
      end
    end
  end

  // ==========================================================================
  // Cases
  // ==========================================================================

  // One read of the function waits on a parked lookup. Bus mastering is
  // cleared, so its head is taken as urgent, and the parked lookup hits
  // DELAY cycles after the take. The read must be answered SLVERR, and the
  // epoch of the hit must be idle once the function's epoch has flipped.
  task automatic urgent_hit(input int delay, input logic epoch);
    int answered;
    int waited;
    answered = slverrs;
    func.bme[FUNC] <= 1'b1;
    lane1_epoch    <= epoch;
    inv.epoch[FUNC] <= epoch;
    @(posedge clk);

    axi.arvalid <= 1'b1;
    axi.araddr  <= DMA_ADDR_W'(48'h1234_0000_0000);
    axi.arid    <= DMA_ID_W'(delay);
    axi.aruser  <= DMA_USER_W'(FUNC) << PASID_W;
    @(posedge clk);
    while (!axi.arready) begin
      @(posedge clk);
    end
    axi.arvalid <= 1'b0;

    // the lookup is parked two cycles after it is sent
    while (!xlate.req_valid) begin
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
    func.bme[FUNC] <= 1'b0;

    waited = 0;
    @(negedge clk);
    while (!u_dut.u_desc.take_rd && waited < SETTLE) begin
      @(negedge clk);
      waited++;
    end
    if (waited == SETTLE) begin
      fail("urgent head not taken");
    end
    repeat (delay) @(negedge clk);
    lane1_valid = 1'b1;
    @(negedge clk);
    lane1_valid = 1'b0;

    waited = 0;
    while (slverrs == answered && waited < SETTLE) begin
      @(posedge clk);
      waited++;
    end
    if (slverrs != answered + 1) begin
      fail($sformatf("read with a hit %0d cycles after its take not answered SLVERR", delay));
    end

    inv.epoch[FUNC] <= !epoch;
    repeat (4) @(posedge clk);
    if (!fence.noncur_idle[FUNC]) begin
      fail($sformatf("epoch %0d still busy after a hit %0d cycles after the take", epoch, delay));
    end
  endtask

  initial begin
    rst_n          = 1'b0;
    lane1_valid    = 1'b0;
    lane1_epoch    = 1'b0;
    regs.req_valid = 1'b0;
    regs.req_write = 1'b0;
    regs.req_func  = '0;
    regs.req_addr  = '0;
    regs.req_wdata = '0;
    regs.req_be    = '0;
    axi.arvalid    = 1'b0;
    axi.arid       = '0;
    axi.araddr     = '0;
    axi.arlen      = 8'd3;
    axi.arsize     = 3'd7;
    axi.arburst    = 2'b01;
    axi.aruser     = '0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    reg_write(REG_CPL_TIMEOUT, TIMEOUT_CYCLES);
    reg_write(REG_TAG_QUOTA, 32'(NUM_TAGS));
    reg_write(REG_BLK_QUOTA, 32'(BLK_NUM));
    reg_write(REG_DESC_QUOTA, 32'(DESC_NUM));

    while (u_dut.reset_quar) begin
      @(posedge clk);
    end

    // the hit in the cycle of the take, then one and two cycles later
    urgent_hit(0, 1'b0);
    urgent_hit(1, 1'b1);
    urgent_hit(2, 1'b0);

    if (errors == 0) begin
      $display("EBL_TEST_PASS hits at and after an urgent take leave no count");
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $display("EBL_TEST_FAIL watchdog (cycle %0d)", cycle);
    $finish;
  end

endmodule
