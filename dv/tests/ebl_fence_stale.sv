// ============================================================================
// ebl_fence_stale.sv : read timed out on its issue list
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int        PASID   = 3;
  localparam addr_t     VA      = 64'h0000_4000_0000_0000;
  localparam bit [31:0] TIMEOUT = 32'h0000_2000;
  localparam bit [31:0] STATUS  = 32'h0000_5A1E;

  int    func_a;
  addr_t phys;

  function automatic addr_t va_of(int page);
    return VA + addr_t'(func_a) * 64'h10_0000_0000 + addr_t'(page) * 4096;
  endfunction

  function automatic longint seq_of_write(addr_t target);
    for (int i = tx_log.size() - 1; i >= 0; i--)
      if (tx_log[i].is_mwr() && {tx_log[i].addr[63:2], 2'b00} == target) return tx_log[i].seq;
    return -1;
  endfunction

  // first memory read into [low, high) at or after log entry first
  function automatic int read_into(int first, addr_t low, addr_t high);
    for (int i = first; i < tx_log.size(); i++)
      if (tx_log[i].is_mrd() && tx_log[i].addr >= low && tx_log[i].addr < high) return i;
    return -1;
  endfunction

  function automatic int credits_left();
    return (tb_top.ctl.hdr_limit[FC_NONPOSTED] - tb_top.ctl.hdr_used[FC_NONPOSTED]) %
        (1 << FC_HDR_W);
  endfunction

  // ==========================================================================
  // Stale read behind starved non-posted credits
  // ==========================================================================

  task automatic test_fence_stale();
    ebl_axi_req warm[$];
    ebl_axi_req stale;
    addr_t      old_pa;
    longint     took;
    longint     done_cycle;
    longint     status_seq;
    int         held_from;
    int         index;
    longint     tick;

    tick   = timeout_cycles / TIMEOUT_TICKS;

    old_pa = phys;
    for (int p = 0; p < 4; p++)
      tb_top.drv.map_page(func_a, PASID, va_of(p), phys + addr_t'(p) * 4096, PAGE_4K);
    tb_top.drv.cmd_ring_setup(func_a, 64);
    tb_top.drv.sync(func_a);
    allow_event(ERR_CPL_TIMEOUT);

    // the TLB holds pages 0 and 1
    warm.push_back(tb_top.dma.read(0, va_of(0), 3, func_a, PASID));
    warm.push_back(tb_top.dma.read(1, va_of(1), 3, func_a, PASID));
    foreach (warm[i]) tb_top.dma.wait_done(warm[i]);
    tb_top.idle(500);

    // every non-posted credit is taken and none comes back
    tb_top.ctl.hold_returns[FC_NONPOSTED] = 1;
    warm.delete();
    while (credits_left() != 0) begin
      warm.push_back(tb_top.dma.read(2, va_of(1) + 512 * (warm.size() % 8), 3, func_a, PASID));
      tb_top.dma.wait_done(warm[$]);
    end
    held_from = tx_log.size();

    // The read waits on the issue list. The INV and WAIT are rung two ticks
    // later, so their command fetch is still inside its own deadline when
    // the credits come back.
    stale = tb_top.dma.read(5, va_of(0), 3, func_a, PASID);
    while (!stale.accepted) @(posedge tb_top.clk);
    stale.exp_error = 1;
    stale.why       = "deadline on the issue list";
    tb_top.idle(int'(2 * tick));
    tb_top.drv.map_page(func_a, PASID, va_of(0), old_pa + 64'h40_0000, PAGE_4K);
    tb_top.drv.inv_range(func_a, PASID, va_of(0), 0);
    tb_top.drv.cmd_wait(func_a, STATUS, 0);

    // the deadline passes with the read still listed
    tb_top.dma.wait_done(stale, 2 * timeout_cycles);
    done_cycle = cycle;
    if (stale.resp.size() == 0 || stale.resp[0] != AXI_SLVERR)
      fail("the read past its deadline was not answered SLVERR");
    index = read_into(held_from, old_pa, old_pa + 4096);
    if (index >= 0) fail($sformatf("the timed-out read left: %s", tx_log[index].sprint()));

    // credits return, the WAIT completes and the read never leaves
    tb_top.ctl.hold_returns[FC_NONPOSTED] = 0;
    tb_top.drv.wait_status_is(func_a, STATUS, took, 4 * timeout_cycles);
    note($sformatf("WAIT done %0d cycles after the read was answered", cycle - done_cycle));
    tb_top.idle(2000);
    index = read_into(held_from, old_pa, old_pa + 4096);
    if (index >= 0) fail($sformatf("memory read of a retired tag: %s", tx_log[index].sprint()));
    status_seq = seq_of_write(tb_top.drv.wait_status[func_a]);
    if (status_seq < 0) fail("no WAIT status write in the log");
  endtask

  initial begin
    tb_top.test_name = "ebl_fence_stale";
    tb_top.start(100, 300, TIMEOUT);
    func_a = tb_top.NF > 1 ? 1 : 0;
    phys = tb_top.drv.alloc_data(64'h100_0000, 64'h20_0000);
    tb_top.drv.setup_pasid_table(func_a, 16);
    void'(tb_top.drv.add_pasid(func_a, PASID));
    tb_top.drv.sync(func_a);
    test_fence_stale();
    tb_top.finish_test();
  end

endmodule
