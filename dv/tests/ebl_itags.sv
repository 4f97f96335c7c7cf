// ============================================================================
// ebl_itags.sv : internal tag pool cases, one per run
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int        PASID   = 3;
  localparam addr_t     VA      = 64'h0000_4000_0000_0000;
  localparam bit [31:0] TIMEOUT = 32'h0000_2000;


  string case_name;
  addr_t phys;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic addr_t va_of(int f, int page);
    return VA + addr_t'(f) * 64'h10_0000_0000 + addr_t'(page) * 4096;
  endfunction

  function automatic addr_t pa_of(int f, int page);
    return phys + addr_t'(f) * 64'h4_0000 + addr_t'(page % 64) * 4096;
  endfunction

  task automatic tables(int f);
    tb_top.drv.setup_pasid_table(f, 16);
    void'(tb_top.drv.add_pasid(f, PASID));
  endtask

  function automatic bit all_okay(ebl_axi_req req);
    if (req.resp.size() == 0) return 0;
    foreach (req.resp[i]) if (req.resp[i] != AXI_OKAY) return 0;
    return 1;
  endfunction

  // internal pool size of this build
  function automatic int pool_size();
    return (2 * tb_top.NF > 64) ? (1 << $clog2(2 * tb_top.NF)) : 64;
  endfunction

  // internal tags held by a function, quarantined ones included
  function automatic int held(int f);
    return int'(tb_top.dut.u_dma_req.u_tags.u_itags.int_used[f]);
  endfunction

  function automatic int pool_free();
    return int'(tb_top.dut.u_dma_req.u_tags.u_itags.free_count);
  endfunction

  // waits until every internal tag is back in the pool
  task automatic wait_pool_full(string when);
    longint begun;
    begun = cycle;
    while (pool_free() != pool_size() && cycle - begun < 4 * timeout_cycles) @(posedge tb_top.clk);
    if (pool_free() != pool_size())
      fail($sformatf("%s: %0d of %0d internal tags free", when, pool_free(), pool_size()));
  endtask

  // ==========================================================================
  // Function reset between the take of a tag and its grant
  // ==========================================================================

  // The reset is raised in the cycle after the tag manager takes a tag for
  // the walker, so quiesce rises before the grant is due and the walker
  // withdraws. The tag must not be granted and must come back to the pool.
  task automatic test_itag_flr_in_grant_window();
    int     f;
    int     hits;
    longint took;
    f    = tb_top.NF > 1 ? 1 : 0;
    hits = 0;
    allow_event(ERR_CPL_TIMEOUT);
    allow_event(ERR_CPL_UNEXPECT);
    for (int attempt = 0; attempt < 4; attempt++) begin
      ebl_axi_req req;
      bit         taken;
      bit         granted;

      tables(f);
      tb_top.drv.map_page(f, PASID, va_of(f, attempt), pa_of(f, attempt), PAGE_4K);
      tb_top.drv.sync(f);
      tb_top.rc.table_delay[f] = 2000;
      req = tb_top.dma.read(attempt, va_of(f, attempt), 0, f, PASID);
      req.may_error = 1;

      // first walker take of the function
      taken = 0;
      for (int i = 0; i < 20000 && !taken; i++) begin
        @(posedge tb_top.clk);
        taken = tb_top.dut.u_dma_req.u_tags.int_take &&
            !tb_top.dut.u_dma_req.u_tags.u_itags.user &&
            int'(tb_top.dut.u_dma_req.u_tags.int_take_func) == f;
      end
      if (!taken) begin
        fail($sformatf("attempt %0d: no internal tag taken for function %0d", attempt, f));
        break;
      end

      fork
        begin
          tb_top.drv.forget_function(f);
          tb_top.ctl.flr(f, took);
        end
        begin
          granted = 0;
          repeat (2) begin
            @(posedge tb_top.clk);
            if (tb_top.dut.u_dma_req.u_tags.int_gnt[0]) granted = 1;
          end
          if (tb_top.dut.u_dma_req.u_tags.u_itags.gnt_due[0] && !granted &&
              tb_top.dut.u_func_mgr.quiesce[f])
            hits++;
          else if (granted)
            note($sformatf("attempt %0d: grant came before the reset", attempt));
        end
      join
      tb_top.rc.table_delay[f] = 0;
      tb_top.dma.wait_done(req);
      tb_top.idle(200);
    end
    if (hits == 0) fail("no function reset landed between a take and its grant");
    note($sformatf("%0d resets landed in the grant window", hits));

    // every tag taken comes back once its quarantine, if any, is over
    tb_top.dma.wait_idle();
    tb_top.idle(int'(3 * timeout_cycles));
    wait_pool_full("after the resets");
    if (held(f) != 0) fail($sformatf("function %0d still holds %0d internal tags", f, held(f)));

    // the function translates again
    tables(f);
    tb_top.drv.map_page(f, PASID, va_of(f, 40), pa_of(f, 40), PAGE_4K);
    tb_top.drv.sync(f);
    begin
      ebl_axi_req again;
      again = tb_top.dma.read(5, va_of(f, 40), 0, f, PASID);
      tb_top.dma.wait_done(again);
      if (!all_okay(again)) fail("read after the resets not answered OKAY");
    end
  endtask

  // ==========================================================================
  // Quarantine built up by function resets
  // ==========================================================================

  // Starts two walks on each function of a group, with their table reads
  // held by the host, and waits until each holds two more internal tags or
  // can take no more.
  task automatic start_walks(int first, int last, int round);
    int     held_before[int];
    bit     waiting;
    longint begun;
    for (int f = first; f <= last; f++) begin
      held_before[f] = held(f);
      tables(f);
    end
    for (int f = first; f <= last; f++) begin
      tb_top.drv.sync(f);
      tb_top.rc.table_delay[f] = int'(3 * timeout_cycles / 2);
      for (int i = 0; i < 2; i++) begin
        ebl_axi_req req;
        req = tb_top.dma.read((4 * f + i) % 256, va_of(f, 512 * (2 * round + i)), 0, f, PASID);
        req.may_error = 1;
      end
    end
    begun = cycle;
    do begin
      @(posedge tb_top.clk);
      waiting = 0;
      for (int f = first; f <= last; f++)
        if (held(f) < held_before[f] + 2 && held(f) < INT_TAG_CAP) waiting = 1;
    end while (waiting && cycle - begun < 2000);
  endtask

  // Resets the functions together, which quarantines every tag they hold.
  task automatic reset_functions(int first, int last);
    for (int f = first; f <= last; f++) tb_top.drv.forget_function(f);
    for (int f = first; f <= last; f++) begin
      automatic int func = f;
      fork
        begin
          longint took;
          tb_top.ctl.flr(func, took);
        end
      join_none
    end
    wait fork;
  endtask

  // Each round starts two walks on every faulty function and resets it, so
  // its tags pile up in quarantine up to the cap. POOL / 8 + 1 functions
  // would hold the whole pool if nothing were kept back. A healthy function
  // must still get a tag and translate.
  task automatic test_itag_reserve();
    int         faulty;
    int         good;
    int         total;
    ebl_axi_req checks[$];
    faulty = pool_size() / INT_TAG_CAP + 1;
    good   = faulty + 1;
    if (good >= tb_top.NF) begin
      fail($sformatf("%0d functions needed, the build has %0d", good + 1, tb_top.NF));
      return;
    end
    allow_event(ERR_CPL_UNEXPECT);
    allow_event(ERR_CPL_TIMEOUT);

    // a longer timeout keeps the first round in quarantine until the last
    tb_top.drv.reg_write(0, REG_CPL_TIMEOUT, 32'h0000_8000);
    tb_top.drv.sync(0);
    tables(good);
    for (int p = 0; p < 4; p++)
      tb_top.drv.map_page(good, PASID, va_of(good, 512 * p), pa_of(good, p), PAGE_4K);
    tb_top.drv.sync(good);

    // four functions at a time keep the eight walks busy
    for (int round = 0; round < INT_TAG_CAP / 2 + 1; round++)
      for (int first = 1; first <= faulty; first += 4) begin
        int last;
        last = (first + 3 < faulty) ? first + 3 : faulty;
        start_walks(first, last, round);
        reset_functions(first, last);
      end
    total = 0;
    for (int f = 1; f <= faulty; f++) total += held(f);
    note($sformatf("%0d reset functions hold %0d of %0d internal tags, %0d free", faulty, total,
                   pool_size(), pool_free()));
    if (total < pool_size() - tb_top.NF)
      fail($sformatf("the reset functions hold only %0d internal tags", total));
    if (pool_free() < tb_top.NF - faulty)
      fail($sformatf("%0d internal tags free for %0d functions that hold none", pool_free(),
                     tb_top.NF - faulty));

    // the healthy function translates while the others are in quarantine
    for (int p = 0; p < 4; p++)
      checks.push_back(tb_top.dma.read(250, va_of(good, 512 * p), 0, good, PASID));
    foreach (checks[i]) begin
      tb_top.dma.wait_done(checks[i], timeout_cycles);
      if (!all_okay(checks[i]))
        fail($sformatf("read %0d of the healthy function %0d not answered OKAY", i, good));
    end
    for (int f = 1; f <= faulty; f++) tb_top.rc.table_delay[f] = 0;
    tb_top.dma.wait_idle();
    wait_pool_full("after the quarantine");
  endtask

  // ==========================================================================
  // Pool and cap at 63 VFs
  // ==========================================================================

  task automatic test_itag_pool_vf63();
    int f;
    f = 5;
    if (tb_top.NF != 64)
      fail($sformatf("case needs the 63-VF build, this one has %0d functions", tb_top.NF));
    if (pool_size() != 128) fail($sformatf("pool from the specification is %0d", pool_size()));
    if (tb_top.dut.u_dma_req.u_tags.ITAGS != 128)
      fail($sformatf("internal pool of %0d tags at 63 VFs", tb_top.dut.u_dma_req.u_tags.ITAGS));
    if (pool_free() != 128) fail($sformatf("%0d internal tags free after reset", pool_free()));

    allow_event(ERR_CPL_UNEXPECT);
    allow_event(ERR_CPL_TIMEOUT);
    for (int round = 0; round < INT_TAG_CAP / 2 + 1; round++) begin
      start_walks(f, f, round);
      note($sformatf("round %0d: function %0d holds %0d internal tags", round, f, held(f)));
      if (held(f) > INT_TAG_CAP) fail($sformatf("function %0d holds %0d internal tags", f, held(f)));
      reset_functions(f, f);
    end
    if (held(f) != INT_TAG_CAP)
      fail($sformatf("function %0d holds %0d internal tags, the cap is %0d", f, held(f),
                     INT_TAG_CAP));
    tb_top.rc.table_delay[f] = 0;
    tb_top.dma.wait_idle();
    wait_pool_full("after the quarantine");
  endtask

  // ==========================================================================
  // Run one case
  // ==========================================================================

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "test_itag_reserve";
    tb_top.test_name = case_name;
    tb_top.start(100, 300, TIMEOUT);
    phys = tb_top.drv.alloc_data(64'h200_0000, 64'h20_0000);

    case (case_name)
      "test_itag_flr_in_grant_window": test_itag_flr_in_grant_window();
      "test_itag_reserve":             test_itag_reserve();
      "test_itag_pool_vf63":           test_itag_pool_vf63();
      default: fail($sformatf("no case %s", case_name));
    endcase
    tb_top.finish_test();
  end

endmodule
