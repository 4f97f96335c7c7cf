// ============================================================================
// ebl_dma_basic.sv : DMA reads and writes through identity tables
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int    PASID  = 5;
  localparam addr_t WINDOW = 64'h20_0000;

  int    func;
  addr_t base;
  int    offsets[] = '{0, 1, 4, 63, 64, 100, 127};

  // every burst length at every start alignment, one page a request
  task automatic sweep(bit write, int first_page);
    int page;
    page = first_page;
    for (int len = 0; len < 32; len++) begin
      foreach (offsets[i]) begin
        addr_t addr;
        addr = base + addr_t'(page) * 4096 + offsets[i];
        if (write) void'(tb_top.dma.write($urandom_range(255, 0), addr, len, func, PASID, -1, page));
        else void'(tb_top.dma.read($urandom_range(255, 0), addr, len, func, PASID));
        page = (page + 1) % 240;
      end
    end
    tb_top.dma.wait_idle();
  endtask

  initial begin
    tb_top.test_name = "dma_basic";
    tb_top.start(100, 100, 32'h0000_4000);
    split_pct   = 0;
    shuffle_pct = 0;
    func = tb_top.NF > 1 ? 1 : 0;
    base = tb_top.drv.alloc_data(WINDOW);
    tb_top.drv.setup_identity(func, PASID, base, WINDOW);

    // reads of untouched memory, then writes, then reads of what was written
    sweep(1'b0, 0);
    sweep(1'b1, 0);
    sweep(1'b0, 0);

    // partial strobes on the first and last beats
    for (int i = 0; i < 32; i++) begin
      addr_t addr;
      int    len;
      len  = $urandom_range(7, 1);
      addr = base + 64'h10_0000 + addr_t'(i) * 4096 + $urandom_range(127, 0);
      void'(tb_top.dma.write(i, addr, len, func, PASID, (len + 1) * 128 - int'(addr % 128) -
                             $urandom_range(127, 0), i));
    end
    tb_top.dma.wait_idle();

    // each MPS and MRRS from 128 to 512 bytes
    for (int mps = 128; mps <= 512; mps *= 2) begin
      for (int mrrs = 128; mrrs <= 512; mrrs *= 2) begin
        tb_top.ctl.set_sizes(func, mps, mrrs);
        tb_top.idle(20);
        for (int i = 0; i < 8; i++) begin
          addr_t addr;
          addr = base + 64'h18_0000 + addr_t'(i) * 4096 + 64 * $urandom_range(3, 0);
          void'(tb_top.dma.write(i, addr, 31 - (addr % 4096) / 128, func, PASID, -1, mps + mrrs + i));
          void'(tb_top.dma.read(8 + i, addr + 64'h4_0000, 31 - (addr % 4096) / 128, func, PASID));
        end
        tb_top.dma.wait_idle();
      end
    end

    // every AXI ID, R and B back-pressure
    rready_pct = 40;
    bready_pct = 40;
    for (int id = 0; id < 256; id++)
      void'(tb_top.dma.read(id, base + addr_t'(id % 64) * 4096, 3, func, PASID));
    tb_top.dma.wait_idle();

    tb_top.finish_test();
  end

endmodule
