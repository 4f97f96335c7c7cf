// ============================================================================
// ebl_flr_walk_itag.sv : walker tag requests met by resets and link downs
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam addr_t     VA          = 64'h0000_7000_0000_0000;
  localparam int        PASIDS      = 64;
  localparam int        PASID       = 3;
  localparam int        LATENCY_MIN = 20;
  localparam int        LATENCY_MAX = 60;

  // Offsets of the reset from the request's acceptance start here, so that a
  // BME fall two cycles ahead of the reset still comes after the acceptance.
  localparam int        FIRST_OFFSET = 2;
  localparam int        EXTRA_OFFSETS = 8;

  // cycles between the end of the link-down resets and link up
  localparam int        LINK_GAP = 20;

  // Offsets of the second pass, in which the request's phase against the
  // cycle count is swept. The hit counts showed withdrawn takes at offsets 12
  // to 14 for a reset and 13 to 14 for a link down, and each band keeps a
  // cycle of margin.
  localparam int        FLR_BAND_FIRST  = 11;
  localparam int        FLR_BAND_LAST   = 15;
  localparam int        LINK_BAND_FIRST = 12;
  localparam int        LINK_BAND_LAST  = 14;

  // walks of one function at a time, and cycles to wait for their reads
  localparam int        WALKS    = 4;
  localparam int        CAP_WAIT = 400;

  `include "ebl_case_common.svh"

  addr_t phys;
  addr_t table_base[MAX_FUNCS];
  int    serial;
  int    vfs[$];
  bit    trace_steps;

  // ==========================================================================
  // Walker tags of the VF under test, counted only
  // ==========================================================================

  int     watch_func = -1;
  int     taken_tag  = -1;
  longint taken_at;
  int     takes;
  int     withdrawn;
  int     swept_first;

  // A walker take of the watched VF is in the window when its request is
  // withdrawn before the grant, and the reset sweep came first when the tag
  // was already marked pending at the cancel.
  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && watch_func >= 0) begin
      if (taken_tag >= 0 && tb_top.dut.u_dma_req.u_tags.int_cancel &&
          int'(tb_top.dut.u_dma_req.u_tags.int_cancel_tag) == taken_tag) begin
        withdrawn++;
        if (tb_top.dut.u_dma_req.u_tags.pending[taken_tag]) swept_first++;
        if (trace_steps)
          note($sformatf("tag %0d of function %0d withdrawn %0d cycles after its take%s",
                         taken_tag, watch_func, cycle - taken_at,
                         tb_top.dut.u_dma_req.u_tags.pending[taken_tag] ?
                         ", already pending" : ""));
        taken_tag = -1;
      end
      if (taken_tag >= 0 && cycle - taken_at > 8) taken_tag = -1;
      if (tb_top.dut.u_dma_req.u_tags.int_take && !tb_top.dut.u_dma_req.u_tags.u_itags.user &&
          int'(tb_top.dut.u_dma_req.u_tags.int_take_func) == watch_func) begin
        takes++;
        taken_tag = int'(tb_top.dut.u_dma_req.u_tags.int_tag);
        taken_at  = cycle;
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  `include "ebl_walk_pages.svh"

  function automatic longint quarantine_tick();
    return quarantine_timeout() / TIMEOUT_TICKS;
  endfunction

  // PASID table, the given PASIDs and the page under each of them
  task automatic tables(int f, int page, int pasids[$]);
    tb_top.drv.setup_pasid_table(f, PASIDS);
    foreach (pasids[i]) begin
      void'(tb_top.drv.add_pasid(f, pasids[i]));
      tb_top.drv.map_page(f, pasids[i], va_of(f, page), pa_of(f, page + i), PAGE_4K);
    end
    tb_top.drv.sync(f);
  endtask

  task automatic wait_cycle(longint when);
    while (cycle < when) @(posedge tb_top.clk);
  endtask

  // the VFs the sweep rotates over, spread across the build's functions
  function automatic void pick_vfs(int count);
    vfs.delete();
    for (int i = 0; i < count; i++) begin
      int f;
      f = 1 + (i * (tb_top.NF - 1)) / count;
      if (f < tb_top.NF && !(f inside {vfs})) vfs.push_back(f);
    end
  endfunction

  // ==========================================================================
  // One step of the sweep
  // ==========================================================================

  // The VF's tables stay in host memory, and only its registers are written
  // again after each reset.
  task automatic restore(int f);
    tb_top.drv.reg_write64(f, REG_PASID_BASE_LO, table_base[f]);
    tb_top.drv.reg_write(f, REG_PASID_SIZE, $clog2(PASIDS));
    tb_top.drv.sync(f);
  endtask

  // A cold read or write of the VF walks from its PASID-table entry. It is
  // offered when the cycle count modulo NF is phase, or at once for a phase
  // below zero. The reset, or the link down, is requested offset cycles after
  // its acceptance, and with a BME fall bme_lead cycles after the reset
  // request (from -2 to 2) when with_bme is set.
  task automatic step(int f, int phase, int offset, bit write, bit link, bit with_bme,
                      int bme_lead);
    ebl_axi_req req;
    longint     at;
    longint     took;
    string      what;

    restore(f);
    watch_func = f;
    taken_tag  = -1;
    if (phase >= 0) while (cycle % tb_top.NF != phase) @(posedge tb_top.clk);
    if (write) req = tb_top.dma.write(serial % 256, va_of(f, 0), 0, f, PASID, -1, serial);
    else req = tb_top.dma.read(serial % 256, va_of(f, 0), 0, f, PASID);
    serial++;
    req.may_error = 1;
    while (!req.accepted) @(posedge tb_top.clk);
    at = req.accept_cycle + offset;
    what = $sformatf("function %0d %s accepted at phase %0d, %s %0d cycles later%s", f,
                     write ? "write" : "read", req.accept_cycle % tb_top.NF,
                     link ? "link down" : "reset", offset,
                     with_bme ? $sformatf(", BME fall at %0d", bme_lead) : "");

    if (link) begin
      wait_cycle(at);
      allow_errors(-1);
      drop_events_of(-1);
      for (int g = 0; g < tb_top.NF; g++) reset_registers(g);
      tb_top.ctl.set_link(0);
      tb_top.ctl.wait_link_resets(took);
      tb_top.idle(LINK_GAP);
      tb_top.ctl.set_link(1);
    end else begin
      fork
        begin
          wait_cycle(at);
          reset_registers(f);
          tb_top.ctl.flr(f, took, 20000, 1);
        end
        begin
          if (with_bme) begin
            wait_cycle(at + bme_lead);
            @(negedge tb_top.clk);
            tb_top.ctl.set_bme(f, 0);
          end
        end
      join
      tb_top.ctl.set_bme(f, 1);
    end

    // answered SLVERR once, as a request of the reset
    tb_top.dma.wait_done(req, timeout_cycles + drain_bound + 1000);
    if (!req.done) fail($sformatf("%s: not answered", what));
    else if (!all_resp(req, AXI_SLVERR)) fail($sformatf("%s: %s not answered SLVERR", what, req.sprint()));
    else if (trace_steps)
      note($sformatf("%s: answered %0d cycles after acceptance", what,
                     req.done_cycle - req.accept_cycle));
    watch_func = -1;
  endtask

  // ==========================================================================
  // Own cap whole and VF served again
  // ==========================================================================

  // walks of the VF on distinct PASID-table lines, answered SLVERR or not
  function automatic void start_walks(int f, int page, int first_pasid, ref ebl_axi_req reqs[$]);
    for (int i = 0; i < WALKS; i++) begin
      ebl_axi_req req;
      req = tb_top.dma.read(serial++ % 256, va_of(f, page), 0, f, first_pasid + 8 * i);
      req.may_error = 1;
      reqs.push_back(req);
    end
  endfunction

  // table reads of the VF issued within the limit from issued on
  task automatic count_reads(int f, longint issued, int want, output int seen);
    longint begun;
    begun = cycle;
    while (tb_top.rc.table_reads_func[f] - issued < want && cycle - begun < CAP_WAIT)
      @(posedge tb_top.clk);
    tb_top.idle(CAP_WAIT / 4);
    seen = int'(tb_top.rc.table_reads_func[f] - issued);
  endtask

  task automatic reset_vf(int f);
    longint took;
    tb_top.drv.forget_function(f);
    tb_top.ctl.flr(f, took, 20000, 1);
  endtask

  // Once every quarantine is over, the VF's table reads are dropped by the
  // host and it is reset after each round of four walks, so the tags of two
  // rounds fill its own cap and the walks of a third round issue no read.
  // A tag of the sweep still counted against the VF would cut the second
  // round short. After this quarantine a read and a write end OKAY.
  task automatic check_cap(int f, int page);
    ebl_axi_req reqs[$];
    int         pasids[$];
    longint     issued;
    int         seen;
    tb_top.rc.table_inject[f] = INJ_DROP;
    for (int round = 0; round < 3; round++) begin
      pasids.delete();
      for (int i = 0; i < WALKS; i++) pasids.push_back(round + 8 * i);
      tables(f, page, pasids);
      issued = tb_top.rc.table_reads_func[f];
      start_walks(f, page, round, reqs);
      count_reads(f, issued, round < 2 ? WALKS : 1, seen);
      if (round < 2 && seen != WALKS)
        fail($sformatf("function %0d: %0d table reads in round %0d after the sweep, expected %0d",
                       f, seen, round, WALKS));
      if (round == 2 && seen != 0)
        fail($sformatf("function %0d: %0d table reads with its cap of %0d held", f, seen,
                       INT_TAG_CAP));
      if (round == 2) tb_top.rc.table_inject[f] = INJ_NONE;
      reset_vf(f);
    end
    foreach (reqs[i]) tb_top.dma.wait_done(reqs[i], timeout_cycles + drain_bound + 1000);

    tb_top.idle(int'((QUAR_TICKS + 1) * quarantine_tick()));
    tables(f, page, '{PASID});
    reqs.delete();
    reqs.push_back(tb_top.dma.read(serial % 256, va_of(f, page) + 64'h80, 1, f, PASID));
    reqs.push_back(tb_top.dma.write((serial + 1) % 256, va_of(f, page) + 64'h400, 1, f, PASID,
                                    -1, serial));
    serial += 2;
    foreach (reqs[i]) begin
      tb_top.dma.wait_done(reqs[i], timeout_cycles + drain_bound + 1000);
      if (!reqs[i].done) fail($sformatf("function %0d: %s not answered", f, reqs[i].sprint()));
      else if (!all_resp(reqs[i], AXI_OKAY))
        fail($sformatf("function %0d: %s not answered OKAY", f, reqs[i].sprint()));
    end
  endtask

  // ==========================================================================
  // Sweep of the reset or link down over the walker's tag request
  // ==========================================================================

  // The reset request, or the link down, is swept over NF + 8 offsets from
  // the acceptance of a cold request, with the VFs of the list in turn and
  // reads and writes alternating. In the reset case every offset runs once
  // without a BME fall and once for every second fall from -2 to 2 cycles
  // around the reset. The reset sweep reaches a function in its own turn
  // among all NF, so a second pass offers the request at every phase of the
  // cycle count modulo NF for each offset of a band around the walker's take.
  task automatic sweep(string name, bit link);
    int offsets;
    int steps;
    int band_first;
    int band_last;
    case_begin(name);
    allow_event(ERR_CPL_UNEXPECT);
    allow_event(ERR_CPL_TIMEOUT);
    pick_vfs(4);
    foreach (vfs[i]) begin
      tables(vfs[i], 0, '{PASID});
      table_base[vfs[i]] = tb_top.drv.pasid_table[vfs[i]];
    end
    tb_top.dma.pick_pct = 100;
    offsets = tb_top.NF + EXTRA_OFFSETS;
    note($sformatf("%0d offsets on VFs %p", offsets, vfs));

    // offsets
    steps = 0;
    for (int offset = FIRST_OFFSET; offset < FIRST_OFFSET + offsets; offset++)
      for (int variant = 0; variant < (link ? 1 : 6); variant++) begin
        int i;
        i = (offset + variant) % vfs.size();
        if (!link && variant != 0 && (offset + variant) % 2 == 0) continue;
        step(vfs[i], -1, offset, steps % 2 == 1, link, variant != 0, variant - 3);
        steps++;
      end
    note($sformatf("offsets: %0d steps, %0d walker takes, %0d withdrawn before their grant, %0d %s",
                   steps, takes, withdrawn, swept_first, "marked pending by the sweep first"));

    // phases
    band_first = link ? LINK_BAND_FIRST : FLR_BAND_FIRST;
    band_last  = link ? LINK_BAND_LAST : FLR_BAND_LAST;
    for (int i = 0; i < (link ? 1 : 2); i++)
      for (int phase = 0; phase < tb_top.NF; phase++)
        for (int offset = band_first; offset <= band_last; offset++) begin
          step(vfs[i], phase, offset, steps % 2 == 1, link, 0, 0);
          steps++;
        end
    note($sformatf("%0d steps, %0d walker takes, %0d withdrawn before their grant, %0d of them %s",
                   steps, takes, withdrawn, swept_first, "marked pending by the sweep first"));
    if (withdrawn == 0) fail("no walker tag request was withdrawn in its grant window");
    tb_top.dma.pick_pct = 90;

    // the VFs have their cap and are served again once the quarantine is over
    tb_top.idle(int'((QUAR_TICKS + 1) * quarantine_tick()));
    tb_top.dma.wait_idle();
    foreach (vfs[i]) check_cap(vfs[i], 64);
    case_end();
  endtask

  // ==========================================================================
  // Run one case
  // ==========================================================================

  initial begin
    trace_steps = $test$plusargs("trace_steps");
    case_select("test_flr_walk_itag");
    tb_top.start(LATENCY_MIN, LATENCY_MAX, CPL_TIMEOUT_MIN);
    phys = tb_top.drv.alloc_data(64'h100_0000, 64'h20_0000);

    if (tb_top.NF < 5) fail($sformatf("the case needs 5 functions, the build has %0d", tb_top.NF));
    else
      case (case_name)
        "test_flr_walk_itag":  sweep(case_name, 0);
        "test_link_walk_itag": sweep(case_name, 1);
        default: fail($sformatf("no case %s", case_name));
      endcase
    tb_top.finish_test();
  end

endmodule
