// ============================================================================
// ebl_resets.sv : each reset alone in mid-traffic, then a first-cycle access
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int        PASID   = 1;
  localparam addr_t     WINDOW  = 64'h8_0000;
  localparam bit [31:0] TIMEOUT = 32'h0000_2000;

  int    funcs[$];
  addr_t base[MAX_FUNCS];
  int    vf;

  task automatic setup(int func);
    tb_top.drv.pasid_table[func] = 0;
    tb_top.drv.roots.delete(tb_top.drv.root_key(func, PASID));
    tb_top.drv.setup_identity(func, PASID, base[func], WINDOW);
  endtask

  task automatic background(int count);
    for (int i = 0; i < count; i++) begin
      int func;
      func = funcs[i % funcs.size()];
      if ($urandom_range(1, 0))
        void'(tb_top.dma.read(i % 64, base[func] + addr_t'(i % 64) * 4096, $urandom_range(7, 0), func,
                              PASID));
      else
        void'(tb_top.dma.write(64 + i % 64, base[func] + 64'h4_0000 + addr_t'(i % 64) * 4096,
                               $urandom_range(7, 0), func, PASID, -1, i));
    end
  endtask

  // requests queued now are presented in the first cycle after the reset
  task automatic first_cycle_access(int func, string what);
    ebl_axi_req req;
    bit [31:0]  data;
    int         status;
    req = tb_top.dma.read(200, base[func], 0, func, PASID);
    fork
      tb_top.drv.mmio_read(func, 0, int'(REG_FUNC_ID), data, status);
    join_none
    while (!req.done) @(posedge tb_top.clk);
    wait fork;
    if (status != CPL_SC || data[FUNC_W-1:0] != func)
      fail($sformatf("first access after %s: REG_FUNC_ID status %0d data %h", what, status, data));
  endtask

  initial begin
    longint took;

    tb_top.test_name = "resets";
    tb_top.start(100, 300, TIMEOUT);
    allow_event(ERR_CPL_UNEXPECT);
    funcs = '{0};
    if (tb_top.NF > 1) funcs.push_back(1);
    if (tb_top.NF > 2) funcs.push_back(2);
    vf = funcs[funcs.size() - 1];
    foreach (funcs[i]) begin
      base[funcs[i]] = tb_top.drv.alloc_data(WINDOW);
      setup(funcs[i]);
    end

    // function-level reset of one VF while all functions run
    background(300);
    tb_top.idle(1500);
    reset_registers(vf);
    tb_top.ctl.flr(vf, took, 200000, 1);
    note($sformatf("FLR took %0d cycles", took));
    first_cycle_access(vf, "FLR");
    tb_top.dma.wait_idle();
    setup(vf);
    background(100);
    tb_top.dma.wait_idle();

    // link down and up
    background(300);
    tb_top.idle(1500);
    // allowed once the link is down, so a request taken at the edge before is live
    tb_top.ctl.set_link(0);
    allow_errors(-1);
    tb_top.ctl.wait_link_resets(took);
    note($sformatf("link-down resets took %0d cycles", took));
    if (took < 200) tb_top.idle(int'(200 - took));
    reset_registers(-1);
    tb_top.ctl.set_link(1);
    first_cycle_access(funcs[0], "link up");
    tb_top.dma.wait_idle();
    tb_top.idle(int'(2 * timeout_cycles));
    foreach (funcs[i]) setup(funcs[i]);
    background(100);
    tb_top.dma.wait_idle();

    // block reset alone; the host still answers the reads issued before it
    background(300);
    tb_top.idle(1500);
    tb_top.reset_in_traffic();

    // Requests the engines still hold are taken after the reset, racing the
    // driver that sets the tables up again, so either answer is right.
    foreach (tb_top.dma.ar_queue[i]) tb_top.dma.ar_queue[i].may_error = 1;
    foreach (tb_top.dma.aw_queue[i]) tb_top.dma.aw_queue[i].may_error = 1;
    tb_top.set_timeout(TIMEOUT);
    first_cycle_access(funcs[0], "rst_n");
    tb_top.wait_quarantine();
    foreach (funcs[i]) setup(funcs[i]);
    background(300);
    tb_top.dma.wait_idle();

    tb_top.finish_test();
  end

endmodule
