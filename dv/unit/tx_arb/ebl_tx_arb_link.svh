// ============================================================================
// ebl_tx_arb_link.svh : register and link down phases of the arbiter testbench
// ============================================================================

  // ==========================================================================
  // Register bus
  // ==========================================================================

  task automatic reg_access(input bit write, input int func_index, input int addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output logic err);
    regs.req_valid <= 1'b1;
    regs.req_write <= write;
    regs.req_func  <= FUNC_W'(func_index);
    regs.req_addr  <= REG_ADDR_W'(addr);
    regs.req_wdata <= wdata;
    regs.req_be    <= 4'hF;
    do @(posedge clk); while (!regs.req_ready);
    regs.req_valid <= 1'b0;
    do @(posedge clk); while (!regs.rsp_valid);
    rdata = regs.rsp_rdata;
    err   = regs.rsp_err;

    // clamped weights, for the bound
    if (write && func_index == 0 && addr >= int'(REG_DRR_WEIGHT) &&
        addr < int'(REG_DRR_WEIGHT) + 4 * NF) begin
      weight_of[(addr-int'(REG_DRR_WEIGHT))/4] = (wdata[15:0] < 16'd64) ? 64 : int'(wdata[15:0]);
    end
  endtask

  task automatic phase_registers();
    logic [31:0] rdata;
    logic        err;
    $display("phase weight registers");
    reg_access(1'b0, 0, int'(REG_DRR_WEIGHT) + 4, '0, rdata, err);
    if (err || rdata != 32'(DRR_WEIGHT_RESET)) begin
      fail($sformatf("weight 1 reads %h after reset", rdata));
    end
    reg_access(1'b1, 0, int'(REG_DRR_WEIGHT) + 8, 32'hABCD_1234, rdata, err);
    reg_access(1'b0, 0, int'(REG_DRR_WEIGHT) + 8, '0, rdata, err);
    if (err || rdata != 32'h0000_1234) begin
      fail($sformatf("weight 2 reads %h after a write", rdata));
    end
    reg_access(1'b0, 0, int'(REG_DRR_WEIGHT) + 4 * NF, '0, rdata, err);
    if (!err) begin
      fail("weight of a function beyond the build answered");
    end
    reg_access(1'b0, 1, int'(REG_DRR_WEIGHT), '0, rdata, err);
    if (!err) begin
      fail("weight register answered a VF");
    end
  endtask

  // ==========================================================================
  // Link down
  // ==========================================================================

  // Link down as the function manager presents it: every function quiesced
  // from the cycle the registered link_up falls, until the arbiter has ended
  // all of its TLPs. The controller loads the limits of the new link.
  task automatic link_down_reset(input int new_hdr[FC_CLASSES], input int new_data[FC_CLASSES]);
    int start;
    link_up = 1'b0;
    @(posedge clk);
    @(posedge clk);
    func.quiesce = '1;
    for (int c = 0; c < FC_CLASSES; c++) begin
      allocated_hdr[c]  = new_hdr[c];
      allocated_data[c] = new_data[c];
      consumed_hdr[c]   = 0;
      consumed_data[c]  = 0;
      in_use_hdr[c]     = 0;
      in_use_data[c]    = 0;
    end
    returns.delete();
    start = cycle;
    while ((flr_ack != '1 || cpl_pending.size() != 0) && cycle - start < 2000) begin
      @(posedge clk);
    end
    if (flr_ack != '1) begin
      fail($sformatf("functions %b did not acknowledge the link-down reset", ~flr_ack));
    end
    if (cpl_pending.size() != 0) begin
      fail("completions not taken while the link is down");
    end
    @(posedge clk);
    func.quiesce = '0;

    // completions ready before the link went down are never sent
    cpl_expected.delete();
    repeat (20) @(posedge clk);
  endtask

  // A TLP of every source is granted and waits for the controller when the
  // link goes down. Each is dropped, and the requests that were ready before
  // the link came up are granted from its first cycle, within the limits of
  // the new link.
  task automatic phase_link_down_prepared();
    int total;
    limit_hdr  = '{16, 16, 8};
    limit_data = '{256, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("link down with TLPs of every source prepared", 1);
    ready_percent = 0;
    for (int s = 0; s < TX_SOURCES; s++) begin
      for (int i = 0; i < 2; i++) begin
        case (s)
          TXS_DMA_RD: add_request(s, (s + i) % NF, 1'b0, fresh_addr(i == 1, 0), 32);
          TXS_DMA_WR: add_request(s, (s + i) % NF, 1'b1, fresh_addr(i == 1, 5), 40);
          TXS_WALK:   add_request(s, (s + i) % NF, 1'b0, fresh_addr(1'b0, 0), 2);
          TXS_RING:   add_request(s, (s + i) % NF, 1'b0, fresh_addr(1'b1, 0), 4);
          TXS_INV_WR: add_request(s, (s + i) % NF, 1'b1, fresh_addr(1'b0, 0), 4);
          default:    add_request(s, (s + i) % NF, 1'b1, fresh_addr(1'b1, 0), 1);
        endcase
      end
    end
    add_completion(1'b1, 1);
    add_completion(1'b0, 0);
    repeat (300) @(posedge clk);
    link_down_reset('{4, 3, 2}, '{40, 0, 2});
    total = 0;
    for (int s = 0; s < TX_SOURCES; s++) begin
      total += lost_tlps[s];
      if (lost_tlps[s] == 0) begin
        fail($sformatf("no TLP of source %0d was dropped at the link down", s));
      end
    end
    $display("  %0d TLPs dropped at the link down, %0d left to send", total, expected.size());

    // ready before the link comes up, so the first grant can follow at once
    for (int i = 0; i < 4; i++) begin
      add_request(TXS_DMA_WR, i % NF, 1'b1, fresh_addr(1'b0, 0), 32);
      add_request(TXS_DMA_RD, (i + 2) % NF, 1'b0, fresh_addr(1'b1, 0), 64);
      add_request(TXS_MSIX, (i + 1) % NF, 1'b1, fresh_addr(1'b1, 0), 1);
    end
    ready_percent = 80;
    repeat (3) @(posedge clk);
    link_up = 1'b1;
    repeat (2) @(posedge clk);
    add_completion(1'b1, 2);
    finish_phase("link down with TLPs of every source prepared");
    if (peak_hdr[FC_NONPOSTED] > 3 || peak_data[FC_POSTED] > 40) begin
      fail("the limits of the new link were exceeded");
    end
  endtask

  // The link goes down right after the first beat of a two-beat write is
  // taken. The write is finished while link_up is low, the TLPs behind it
  // are dropped, and nothing starts until the link is up again.
  task automatic phase_link_down_mid_tlp();
    logic [63:0] addr;
    limit_hdr  = '{32, 32, 8};
    limit_data = '{1024, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("link down inside a TLP", 2);
    ready_percent    = 100;
    req_gap_percent  = 0;
    data_gap_percent = 0;
    addr = fresh_addr(1'b0, 0);
    add_request(TXS_DMA_WR, 1, 1'b1, addr, 48);
    watch_addr = addr;
    for (int i = 0; i < 8; i++) begin
      add_request(TXS_DMA_RD, i % NF, 1'b0, fresh_addr(1'b0, 0), 16);
      add_request(TXS_DMA_WR, (i + 2) % NF, 1'b1, fresh_addr(1'b0, 0), 48);
    end
    while (!watch_started) begin
      @(posedge clk);
    end
    link_up       = 1'b0;
    ready_percent = 30;
    repeat (10) @(posedge clk);
    if (expected.exists(addr)) begin
      fail("write cut by the link down was not finished");
    end
    if (down_ends == 0) begin
      fail("no TLP ended while link_up was low");
    end
    $display("  %0d TLPs ended while link_up was low", down_ends);
    link_down_reset('{32, 32, 8}, '{1024, 0, 8});
    link_up = 1'b1;
    finish_phase("link down inside a TLP");
    req_gap_percent  = 30;
    data_gap_percent = 20;
  endtask
