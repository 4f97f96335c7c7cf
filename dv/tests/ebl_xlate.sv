// ============================================================================
// ebl_xlate.sv : walks, faults, invalidations and the fence
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int    PASID = 7;
  localparam addr_t VA    = 64'h0000_3000_0000_0000;

  int    func;
  int    other;
  addr_t phys;

  task automatic read_check(addr_t va, int len, int pasid = PASID, int f = -1);
    ebl_axi_req req;
    req = tb_top.dma.read($urandom_range(255, 0), va, len, f < 0 ? func : f, pasid);
    while (!req.done) @(posedge tb_top.clk);
  endtask

  task automatic write_check(addr_t va, int len, int pasid = PASID);
    ebl_axi_req req;
    req = tb_top.dma.write($urandom_range(255, 0), va, len, func, pasid, -1, int'(va[31:0]));
    while (!req.done) @(posedge tb_top.clk);
  endtask

  function automatic int tlp_after(longint seq, addr_t lo, addr_t hi);
    foreach (tx_log[i])
      if (tx_log[i].seq > seq && !tx_log[i].is_cpl() && tx_log[i].addr >= lo && tx_log[i].addr < hi)
        return i;
    return -1;
  endfunction

  // the latest MWr to target
  function automatic longint seq_of_write(addr_t target);
    for (int i = tx_log.size() - 1; i >= 0; i--)
      if (tx_log[i].is_mwr() && {tx_log[i].addr[63:2], 2'b00} == target) return tx_log[i].seq;
    return -1;
  endfunction

  // pages of each size, mapped away from their virtual addresses
  task automatic walks();
    tb_top.drv.map_page(func, PASID, VA + 64'h0000, phys + 64'h5000, PAGE_4K);
    tb_top.drv.map_page(func, PASID, VA + 64'h1_0000, phys + 64'h2_0000, PAGE_64K);
    tb_top.drv.map_page(func, PASID, VA + 64'h20_0000, phys + 64'h40_0000, PAGE_2M);
    tb_top.drv.map_page(func, PASID, VA + 64'h8000_0000, phys + 64'h80_0000, PAGE_4K, 1, 1, 1);
    for (int pass = 0; pass < 2; pass++) begin
      read_check(VA + 64'h0040, 3);
      read_check(VA + 64'h1_0000 + 64'h7000, 7);
      read_check(VA + 64'h20_0000 + 64'h1F_F000, 31);
      read_check(VA + 64'h8000_0000, 1);
      write_check(VA + 64'h1_0000 + 64'hF000 + 128 * pass, 3);
      write_check(VA + 64'h20_0000 + 64'h1000 * pass, 15);
      write_check(VA + 64'h8000_0100, 0);
    end
  endtask

  // each fault kind answers SLVERR and leaves its record
  task automatic faults();
    addr_t va;
    va = VA + 64'h4000_0000;
    tb_top.drv.map_page(func, PASID, va + 64'h0000, phys + 64'h9000, PAGE_4K, 1, 0, 0);
    tb_top.drv.map_page(func, PASID, va + 64'h1000, phys + 64'hA000, PAGE_4K, 0, 1, 0);
    tb_top.drv.map_page(func, PASID, va + 64'h2000, phys + 64'hB000, PAGE_4K);
    tb_top.drv.set_entry(func, PASID, va + 64'h2000, 1,
                         tb_top.drv.leaf_pte(phys + 64'hB000, PAGE_4K, 1, 1, 0) | 64'h40);
    tb_top.drv.map_page(func, PASID, va + 64'h3000, phys + 64'hC000, PAGE_4K);
    tb_top.drv.set_entry(func, PASID, va + 64'h3000, 1, 64'h0);
    tb_top.drv.map_page(func, PASID, va + 64'h80_0000_0000, phys, PAGE_4K);
    tb_top.drv.set_entry(func, PASID, va + 64'h80_0000_0000, 3,
                         tb_top.drv.leaf_pte(64'h4000_0000, PAGE_4K, 1, 1, 0));
    write_check(va + 64'h0000, 0);
    read_check(va + 64'h1000, 0);
    read_check(va + 64'h2000, 0);
    read_check(va + 64'h3000, 0);
    read_check(va + 64'h80_0000_0000, 0);
    read_check(VA, 0, 20);
    read_check(VA, 0, 3);
  endtask

  // each invalidation kind, then WAIT; nothing after the status uses the old page
  task automatic invalidations();
    longint took;
    longint status_seq;
    addr_t  va;
    addr_t  old_pa;
    ebl_cmd_op_e kinds[3] = '{CMD_INV_RANGE, CMD_INV_PASID, CMD_INV_FUNC};
    foreach (kinds[k]) begin
      va     = VA + 64'h6000_0000 + 64'h20_0000 * k;
      old_pa = phys + 64'h10_0000 + 64'h2000 * k;
      tb_top.drv.map_page(func, PASID, va, old_pa, PAGE_4K);
      read_check(va, 3);
      tb_top.drv.map_page(func, PASID, va, old_pa + 64'h1000, PAGE_4K);
      case (kinds[k])
        CMD_INV_RANGE: tb_top.drv.inv_range(func, PASID, va, 0);
        CMD_INV_PASID: tb_top.drv.inv_pasid(func, PASID);
        default:       tb_top.drv.inv_func(func);
      endcase
      tb_top.drv.cmd_wait(func, 32'h600D_0000 + k, 1, 5);
      tb_top.drv.wait_status_is(func, 32'h600D_0000 + k, took);
      status_seq = seq_of_write(tb_top.drv.wait_status[func]);
      read_check(va, 3);
      if (tlp_after(status_seq, old_pa, old_pa + 4096) >= 0)
        fail($sformatf("TLP to the old page %h after WAIT of %s", old_pa, kinds[k].name()));
    end
  endtask

  initial begin
    tb_top.test_name = "xlate";
    tb_top.start(100, 400, 32'h0000_4000);
    func  = tb_top.NF > 1 ? 1 : 0;
    other = tb_top.NF > 2 ? 2 : -1;
    phys  = tb_top.drv.alloc_data(64'h100_0000, 64'h20_0000);
    tb_top.drv.setup_pasid_table(func, 16);
    void'(tb_top.drv.add_pasid(func, PASID));
    tb_top.drv.set_pasid_entry(func, 3, 64'h0);
    tb_top.drv.cmd_ring_setup(func, 64);
    tb_top.drv.fault_ring_setup(func, 256);
    tb_top.drv.msix_setup(func, 5);
    if (other >= 0) tb_top.drv.setup_identity(other, PASID, VA, 64'h10_0000);
    tb_top.drv.sync(func);

    walks();
    faults();
    invalidations();
    tb_top.finish_test();
  end

endmodule
