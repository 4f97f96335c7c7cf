// ============================================================================
// ebl_small_weight.sv : smallest DRR weight behind one posted TLP of room
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int        PASID        = 5;
  localparam bit [31:0] TIMEOUT      = 32'h0000_2000;
  localparam addr_t     AREA         = 64'h20_0000;
  localparam int        LARGEST_TLP  = 512;
  localparam int        SMALL_WEIGHT = 64;
  localparam int        LARGE_WEIGHT = 4096;
  localparam int        RUN_CYCLES   = 100000;
  localparam int        SLOTS        = 1024;

  // requests each function keeps open
  localparam int SMALL_WRITES = 2;
  localparam int OTHER_WRITES = 12;
  localparam int OTHER_READS  = 4;

  int     func_a;
  int     func_b;
  int     func_c;
  addr_t  area[MAX_FUNCS];
  int     slot[MAX_FUNCS];
  bit     feeding;
  int     small_okay;
  int     small_slverr;
  longint small_longest;
  longint other_longest;
  longint earliest_deadline;

  // ==========================================================================
  // Tables and requests
  // ==========================================================================

  // one identity-mapped 2 MB page per function
  task automatic map_area(int f);
    area[f] = tb_top.drv.alloc_data(AREA, AREA);
    if (tb_top.drv.pasid_table[f] == 0) tb_top.drv.setup_pasid_table(f, 16);
    void'(tb_top.drv.add_pasid(f, PASID));
    tb_top.drv.map_range(f, PASID, area[f], area[f], AREA, PAGE_2M);
    tb_top.drv.sync(f);
  endtask

  function automatic addr_t next_slot(int f);
    addr_t va;
    va      = area[f] + addr_t'(slot[f]) * LARGEST_TLP;
    slot[f] = (slot[f] + 1) % SLOTS;
    return va;
  endfunction

  // A write of the small-weight function may be answered SLVERR, but only
  // once it has passed its deadline, eight ticks after acceptance.
  task automatic check_small_write(ebl_axi_req req);
    longint took;
    while (!req.done) @(posedge tb_top.clk);
    took = req.first_resp_cycle - req.accept_cycle;
    if (took > small_longest) small_longest = took;
    if (req.any_slverr()) begin
      small_slverr++;
      if (took < earliest_deadline)
        fail($sformatf("%s answered SLVERR %0d cycles after acceptance, before its deadline at %0d",
                       req.sprint(), took, earliest_deadline));
    end else begin
      small_okay++;
    end
  endtask

  // 512-byte writes of the small-weight function
  task automatic feed_small(int f);
    ebl_axi_req open[$];
    int         serial;
    serial = 0;
    while (feeding) begin
      for (int i = 0; i < open.size(); i++)
        if (open[i].done) begin
          open.delete(i);
          i--;
        end
      if (open.size() < SMALL_WRITES) begin
        ebl_axi_req req;
        req = tb_top.dma.write(4 * f + serial++ % 4, next_slot(f), LARGEST_TLP / 128 - 1, f, PASID,
                               -1, $urandom());
        req.may_error = 1;
        open.push_back(req);
        fork
          check_small_write(req);
        join_none
      end
      @(posedge tb_top.clk);
    end
  endtask

  function automatic void note_other(ebl_axi_req req);
    if (req.first_resp_cycle - req.accept_cycle > other_longest)
      other_longest = req.first_resp_cycle - req.accept_cycle;
  endfunction

  // 512-byte writes and reads, always answered OKAY
  task automatic feed_other(int f);
    ebl_axi_req reads[$];
    ebl_axi_req writes[$];
    int         serial;
    serial = 0;
    while (feeding) begin
      for (int i = 0; i < reads.size(); i++)
        if (reads[i].done) begin
          note_other(reads[i]);
          reads.delete(i);
          i--;
        end
      for (int i = 0; i < writes.size(); i++)
        if (writes[i].done) begin
          note_other(writes[i]);
          writes.delete(i);
          i--;
        end
      if (reads.size() < OTHER_READS)
        reads.push_back(tb_top.dma.read(4 * f + serial++ % 4, next_slot(f), LARGEST_TLP / 128 - 1,
                                        f, PASID));
      if (writes.size() < OTHER_WRITES)
        writes.push_back(tb_top.dma.write(128 + 4 * f + serial++ % 4, next_slot(f),
                                          LARGEST_TLP / 128 - 1, f, PASID, -1, $urandom()));
      @(posedge tb_top.clk);
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    tb_top.test_name = "test_small_weight_deadline";

    // posted credits for one maximum TLP
    tb_top.ctl.set_credits(FC_POSTED, 8, LARGEST_TLP / 16, 0);
    tb_top.start(100, 300, TIMEOUT);
    func_a = tb_top.NF > 1 ? 1 : 0;
    func_b = tb_top.NF > 2 ? 2 : 0;
    func_c = tb_top.NF > 3 ? 3 : 0;
    if (func_c == func_b) fail("test_small_weight_deadline needs three VFs");
    earliest_deadline = 7 * timeout_cycles / TIMEOUT_TICKS;

    // the small weight is the only function of MPS 512
    tb_top.ctl.set_sizes(func_a, LARGEST_TLP, 512);
    tb_top.ctl.set_sizes(func_b, 128, 512);
    tb_top.ctl.set_sizes(func_c, 128, 512);
    tb_top.drv.reg_write(0, int'(REG_DRR_WEIGHT) + 4 * func_a, SMALL_WEIGHT);
    tb_top.drv.reg_write(0, int'(REG_DRR_WEIGHT) + 4 * func_b, LARGE_WEIGHT);
    tb_top.drv.reg_write(0, int'(REG_DRR_WEIGHT) + 4 * func_c, LARGE_WEIGHT);
    tb_top.drv.sync(0);
    map_area(func_a);
    map_area(func_b);
    map_area(func_c);

    feeding = 1;
    fork
      feed_small(func_a);
      feed_other(func_b);
      feed_other(func_c);
    join_none
    tb_top.idle(RUN_CYCLES);
    feeding = 0;
    tb_top.dma.wait_idle();
    tb_top.idle(100);

    $display("EBL_MEASURE small_weight_writes %0d OKAY %0d SLVERR, longest answer %0d cycles, deadline from %0d",
             small_okay, small_slverr, small_longest, earliest_deadline);
    $display("EBL_MEASURE large_weight_requests longest answer %0d cycles", other_longest);
    if (small_okay + small_slverr == 0) fail("no write of the small-weight function was answered");
    if (2 * small_longest < earliest_deadline)
      fail($sformatf("the longest small-weight write took %0d cycles, too short to near its deadline",
                     small_longest));
    tb_top.finish_test();
  end

endmodule
