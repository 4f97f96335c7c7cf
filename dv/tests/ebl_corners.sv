// ============================================================================
// ebl_corners.sv : corner cases of translation and completions
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int    PASID = 2;
  localparam addr_t VA    = 64'h0000_5000_0000_0000;

  int    func;
  addr_t phys;

  // the latest MWr to target
  function automatic longint seq_of_write(addr_t target);
    for (int i = tx_log.size() - 1; i >= 0; i--)
      if (tx_log[i].is_mwr() && {tx_log[i].addr[63:2], 2'b00} == target) return tx_log[i].seq;
    return -1;
  endfunction

  // an invalidation lands while the walk for the same page is in flight
  task automatic inval_during_walk();
    ebl_axi_req req;
    longint     took;
    longint     status_seq;
    addr_t      va;
    addr_t      old_pa;
    addr_t      new_pa;
    va     = VA + 64'h10_0000;
    old_pa = phys + 64'h1000;
    new_pa = phys + 64'h9000;
    for (int i = 0; i < 4096; i++) host.write_byte(new_pa + i, host.read_byte(old_pa + i));
    tb_top.drv.map_page(func, PASID, va, old_pa, PAGE_4K);
    latency_min = 1500;
    latency_max = 1600;
    req = tb_top.dma.read(1, va, 7, func, PASID);
    tb_top.idle(300);
    req.alt_pa  = new_pa;
    req.has_alt = 1;
    tb_top.drv.map_page(func, PASID, va, new_pa, PAGE_4K);
    latency_min = 50;
    latency_max = 100;
    tb_top.drv.inv_range(func, PASID, va, 0);
    tb_top.drv.cmd_wait(func, 32'h0000_C001, 0);
    tb_top.drv.wait_status_is(func, 32'h0000_C001, took);
    while (!req.done) @(posedge tb_top.clk);
    status_seq = seq_of_write(tb_top.drv.wait_status[func]);
    foreach (tx_log[i])
      if (tx_log[i].seq > status_seq && tx_log[i].is_mrd() &&
          tx_log[i].addr >= old_pa && tx_log[i].addr < old_pa + 4096)
        fail($sformatf("MRd of the old page after WAIT: %s", tx_log[i].sprint()));
  endtask

  // UR after part of a split read
  task automatic ur_after_part();
    ebl_axi_req req;
    split_pct   = 100;
    inject_func = func;
    inject_next.push_back(INJ_UR_PARTIAL);
    req = tb_top.dma.read(2, VA, 3, func, PASID);
    while (!req.done) @(posedge tb_top.clk);
    inject_func = -1;
    split_pct   = 50;
  endtask

  // a full TLB while every walker waits on host memory
  task automatic full_tlb();
    int pages;
    pages = tb_top.TLB_ENTRIES + 32;
    latency_min = 1200;
    latency_max = 1600;
    for (int f = 0; f < tb_top.NF && f < 4; f++)
      for (int p = 0; p < pages; p++)
        void'(tb_top.dma.read(p % 256, VA + 64'h100_0000 + addr_t'(p) * 4096, 0, f, PASID));
    tb_top.dma.wait_idle();
    latency_min = 50;
    latency_max = 100;
  endtask

  // a PTE with a reserved bit in the middle of a prefetched leaf line
  task automatic reserved_in_prefetch();
    addr_t va;
    va = VA + 64'h200_0000;
    for (int p = 0; p < 64; p++) tb_top.drv.map_page(func, PASID, va + 4096 * p, phys + 4096 * p, PAGE_4K);
    tb_top.drv.set_entry(func, PASID, va + 4096 * 21, 1,
                         tb_top.drv.leaf_pte(phys + 4096 * 21, PAGE_4K, 1, 1, 0) | 64'h80);
    for (int p = 0; p < 64; p++) void'(tb_top.dma.read(p % 16, va + 4096 * p, 31, func, PASID));
    tb_top.dma.wait_idle();
  endtask

  initial begin
    tb_top.test_name = "corners";
    tb_top.start(50, 100, 32'h0000_8000);
    func = tb_top.NF > 1 ? 1 : 0;
    phys = tb_top.drv.alloc_data(64'h10_0000);
    for (int f = 0; f < tb_top.NF && f < 4; f++) begin
      tb_top.drv.setup_pasid_table(f, 4);
      void'(tb_top.drv.add_pasid(f, PASID));
      tb_top.drv.map_identity(f, PASID, VA + 64'h100_0000, 64'h10_0000);
    end
    tb_top.drv.map_page(func, PASID, VA, phys, PAGE_4K);
    tb_top.drv.cmd_ring_setup(func, 16);
    tb_top.drv.fault_ring_setup(func, 64);
    tb_top.drv.sync(func);

    inval_during_walk();
    ur_after_part();
    full_tlb();
    reserved_in_prefetch();
    tb_top.finish_test();
  end

endmodule
