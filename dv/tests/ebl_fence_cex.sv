// ============================================================================
// ebl_fence_cex.sv : fence counterexamples swept across their cycles
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int        PASID        = 3;
  localparam int        IDLE_PASID   = 9;
  localparam addr_t     VA           = 64'h0000_6000_0000_0000;
  localparam addr_t     FILLER_VA    = 64'h0000_6100_0000_0000;
  localparam addr_t     MOVED        = 64'h10_0000;
  localparam addr_t     FILLER_PA    = 64'h20_0000;
  localparam bit [31:0] TIMEOUT      = 32'h0000_2000;
  localparam bit [31:0] STATUS       = 32'h5E00_0000;
  localparam int        LATENCY      = 150;
  localparam int        WALK_LATENCY = 100;
  localparam int        LAST_DELAY   = LATENCY + 150;
  localparam int        MAX_RUNS     = 40;

  // Pages of successive runs are 64 pages apart. Their leaf lines are then
  // not neighbours, and no run starts a prefetch stream into the next.
  localparam int        SPACING      = 64;

  `include "ebl_cpl_monitor.svh"
  `include "ebl_case_common.svh"

  typedef struct {
    longint at;
    addr_t  addr;
    int     id;
  } ar_seen_t;

  typedef struct {
    int     delay;
    longint gap;
    bit     old;
    bit     walked;
  } run_t;

  int       func;
  addr_t    phys;
  seen_t    sent[$];
  ar_seen_t accepted[$];
  run_t     runs[$];

  // ==========================================================================
  // Port monitors
  // ==========================================================================

  // transmitted request headers
  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && tb_top.tx_valid && tb_top.tx_ready) begin
      for (int s = 0; s < SEGS; s++) begin
        if (tb_top.tx_sop[s]) begin
          ebl_tlp tlp;
          tlp = new();
          tlp.unpack(tb_top.tx_hdr[HDR_W * s +: HDR_W]);
          if (!tlp.is_cpl()) sent.push_back('{clock_edges, tlp});
        end
      end
    end
  end

  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && tb_top.s_axi_arvalid && tb_top.s_axi_arready)
      accepted.push_back('{clock_edges, addr_t'(tb_top.s_axi_araddr), int'(tb_top.s_axi_arid)});
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic addr_t va_of(int run);
    return VA + addr_t'(run) * SPACING * 4096;
  endfunction

  function automatic addr_t old_frame(int run);
    return phys + addr_t'(run) * 4096;
  endfunction

  function automatic addr_t new_frame(int run);
    return phys + MOVED + addr_t'(run) * 4096;
  endfunction

  function automatic addr_t leaf_line(addr_t va);
    return tb_top.drv.entry_addr(func, PASID, va, 1) & ~addr_t'(63);
  endfunction

  function automatic bit in_range(addr_t address, addr_t low, addr_t bytes);
    return address >= low && address < low + bytes;
  endfunction

  function automatic string frame_name(bit old);
    return old ? "old" : "new";
  endfunction

  // old mapping, copied new frame
  function automatic void prepare_page(int run);
    tb_top.drv.map_page(func, PASID, va_of(run), old_frame(run), PAGE_4K);
    for (int i = 0; i < 4096; i++)
      host.write_byte(new_frame(run) + i, host.read_byte(old_frame(run) + i));
    add_alias(old_frame(run), new_frame(run));
  endfunction

  function automatic int credits_left();
    int left;
    left = (tb_top.ctl.hdr_limit[FC_NONPOSTED] - tb_top.ctl.hdr_used[FC_NONPOSTED]) %
           (1 << FC_HDR_W);
    return left < 0 ? left + (1 << FC_HDR_W) : left;
  endfunction

  // first request into a range
  function automatic int sent_into(int first, addr_t low, addr_t bytes);
    for (int i = first; i < sent.size(); i++)
      if (in_range(sent[i].tlp.addr, low, bytes)) return i;
    return -1;
  endfunction

  function automatic int sent_after(longint after);
    for (int i = 0; i < sent.size(); i++)
      if (sent[i].at > after) return i;
    return sent.size();
  endfunction

  // last completion of a request
  function automatic longint done_edge(int index);
    if (index < 0) return -1;
    foreach (received[i])
      if (received[i].at > sent[index].at && received[i].tlp.tag == sent[index].tlp.tag &&
          received[i].tlp.bc_bytes() <= 4 * received[i].tlp.len_dw())
        return received[i].at;
    return -1;
  endfunction

  function automatic longint ar_edge(longint after, addr_t addr, int id);
    foreach (accepted[i])
      if (accepted[i].at > after && accepted[i].addr == addr && accepted[i].id == id)
        return accepted[i].at;
    return -1;
  endfunction

  // WAIT without its doorbell
  task automatic push_wait(bit [31:0] value);
    addr_t status;
    status = tb_top.drv.wait_status[func];
    host.write32(status, 32'h0);
    expect_wait(func, status, value, -1);
    tb_top.drv.cmd_push(func, tb_top.drv.make_cmd(CMD_WAIT, 0, status, value), 0);
  endtask

  task automatic push_inv(addr_t va);
    tb_top.drv.cmd_push(func, tb_top.drv.make_cmd(CMD_INV_RANGE, PASID, va, 0), 0);
  endtask

  // Every run posts one whole ring line, so its commands come in with one
  // read. The idle PASID holds no translation, which makes its invalidation
  // a filler.
  task automatic push_filler();
    tb_top.drv.cmd_push(func, tb_top.drv.make_cmd(CMD_INV_PASID, IDLE_PASID), 0);
  endtask

  // ring read of the line
  task automatic wait_ring_read(int first, output int index);
    addr_t  base;
    longint begun;
    base  = tb_top.drv.cmd_base[func];
    begun = cycle;
    index = -1;
    while (index < 0) begin
      @(negedge tb_top.clk);
      for (int i = first; i < sent.size() && index < 0; i++)
        if (sent[i].tlp.is_mrd() && in_range(sent[i].tlp.addr, base, 64 * CMD_BYTES)) index = i;
      if (cycle - begun > 20000) begin
        fail("no command-ring read after the doorbell");
        return;
      end
    end
  endtask

  task automatic wait_done_edge(int index, output longint at);
    longint begun;
    begun = cycle;
    at    = done_edge(index);
    while (at < 0) begin
      @(negedge tb_top.clk);
      at = done_edge(index);
      if (cycle - begun > 20000) begin
        fail($sformatf("no completion for %s", sent[index].tlp.sprint()));
        return;
      end
    end
  endtask

  // non-posted credits down to keep
  task automatic take_credits(int keep);
    ebl_axi_req fillers[$];
    while (credits_left() > keep) begin
      for (int i = 0; i < credits_left() - keep && i < 32; i++)
        fillers.push_back(tb_top.dma.read(16 + i % 16, FILLER_VA + 128 * i, 0, func, PASID));
      foreach (fillers[i]) tb_top.dma.wait_done(fillers[i]);
      fillers.delete();
      tb_top.idle(50);
    end
  endtask

  // ==========================================================================
  // Flip in the lookup
  // ==========================================================================

  // The read is issued delay cycles after the ring read has left. Gap is the
  // edge of the ring completion less the edge of the read's AR.
  task automatic run_flip(int delay, output run_t result);
    ebl_axi_req warm;
    ebl_axi_req read;
    int         run;
    int         mark;
    int         ring;
    int         mrd;
    int         status;
    int         stale;
    addr_t      va;
    longint     ring_in;
    longint     read_in;
    longint     accept;
    longint     took;
    bit [31:0]  value;

    run   = runs.size();
    va    = va_of(run);
    value = STATUS + run;
    prepare_page(run);

    // page cached, one credit left
    warm = tb_top.dma.read(1, va, 0, func, PASID);
    tb_top.dma.wait_done(warm);
    warm = tb_top.dma.read(2, FILLER_VA, 0, func, PASID);
    tb_top.dma.wait_done(warm);
    tb_top.idle(400);
    tb_top.ctl.hold_returns[FC_NONPOSTED] = 1;
    take_credits(1);

    // ring read takes the last credit
    tb_top.drv.map_page(func, PASID, va, new_frame(run), PAGE_4K);
    mark = sent.size();
    push_inv(va);
    push_inv(va);
    push_wait(value);
    push_filler();
    tb_top.drv.cmd_ring_doorbell(func);
    wait_ring_read(mark, ring);
    if (ring < 0) begin
      tb_top.ctl.hold_returns[FC_NONPOSTED] = 0;
      return;
    end

    tb_top.idle(delay);
    @(negedge tb_top.clk);
    read = tb_top.dma.read(5, va, 0, func, PASID);
    while (!read.accepted) @(negedge tb_top.clk);
    wait_done_edge(ring, ring_in);
    tb_top.idle(400);
    tb_top.ctl.hold_returns[FC_NONPOSTED] = 0;
    tb_top.dma.wait_done(read);
    tb_top.drv.wait_status_is(func, value, took, 20000);
    tb_top.idle(300);

    // frame used and status edge
    accept = ar_edge(sent[ring].at, va, 5);
    mrd    = -1;
    for (int i = sent_after(accept); i < sent.size() && mrd < 0; i++)
      if (in_range(sent[i].tlp.addr, old_frame(run), 4096) ||
          in_range(sent[i].tlp.addr, new_frame(run), 4096))
        mrd = i;
    status = -1;
    for (int i = ring; i < sent.size() && status < 0; i++)
      if (sent[i].tlp.is_mwr() && sent[i].tlp.addr == tb_top.drv.wait_status[func]) status = i;
    if (accept < 0 || mrd < 0 || status < 0) begin
      fail($sformatf("run %0d: read accepted at %0d, its MRd %0d, status write %0d", run, accept,
                     mrd, status));
      return;
    end
    read_in = done_edge(mrd);
    if (read_in < 0) fail($sformatf("run %0d: no completion for %s", run, sent[mrd].tlp.sprint()));

    result.delay  = delay;
    result.gap    = ring_in - accept;
    result.old    = in_range(sent[mrd].tlp.addr, old_frame(run), 4096);
    result.walked = 0;
    note($sformatf({"run %0d: delay %0d, ring read out at %0d and in at %0d, read accepted ",
                    "at %0d, gap %0d, MRd out at %0d to the %s frame and in at %0d, status out ",
                    "at %0d"},
                   run, delay, sent[ring].at, ring_in, accept, result.gap, sent[mrd].at,
                   frame_name(result.old), read_in, sent[status].at));

    if (result.old && !(sent[status].at > read_in))
      fail($sformatf("run %0d: WAIT status out at %0d, the old-frame read completed at %0d", run,
                     sent[status].at, read_in));
    stale = sent_into(status + 1, old_frame(run), 4096);
    if (stale >= 0)
      fail($sformatf("run %0d: old frame used at %0d after the WAIT status: %s", run,
                     sent[stale].at, sent[stale].tlp.sprint()));
  endtask

  // ==========================================================================
  // Invalidation at walk delivery
  // ==========================================================================

  // The first read's leaf line is released delay cycles after the ring read
  // has left. Gap is the edge of the ring completion less the edge of the
  // leaf-line completion.
  task automatic run_delivery(int delay, output run_t result);
    ebl_axi_req first;
    ebl_axi_req second;
    int         run;
    int         mark;
    int         ring;
    int         leaf;
    int         first_mrd;
    int         second_mrd;
    int         status;
    int         stale;
    int         rewalk;
    addr_t      va;
    addr_t      line;
    longint     ring_in;
    longint     leaf_in;
    longint     first_in;
    longint     second_at;
    longint     took;
    longint     begun;
    bit [31:0]  value;
    string      leaf_note;

    run   = runs.size();
    va    = va_of(run);
    value = STATUS + run;
    prepare_page(run);
    line  = leaf_line(va);

    // old leaf line held
    tb_top.rc.hold_tables[func] = 1;
    mark  = sent.size();
    first = tb_top.dma.read(1, va, 0, func, PASID);
    leaf  = -1;
    begun = cycle;
    while (leaf < 0) begin
      @(negedge tb_top.clk);
      foreach (tb_top.rc.held[h])
        for (int i = mark; i < sent.size(); i++)
          if (sent[i].tlp.is_mrd() && sent[i].tlp.tag == tb_top.rc.held[h].tag &&
              in_range(sent[i].tlp.addr, line, 64))
            leaf = i;
      if (leaf < 0 && tb_top.rc.held.size() != 0) tb_top.rc.release_held(WALK_LATENCY);
      if (cycle - begun > 20000) begin
        fail($sformatf("run %0d: no read of the leaf line %h", run, line));
        tb_top.rc.hold_tables[func] = 0;
        tb_top.rc.release_held(0);
        return;
      end
    end

    tb_top.drv.map_page(func, PASID, va, new_frame(run), PAGE_4K);
    push_inv(va);
    push_wait(value);
    push_filler();
    push_filler();
    tb_top.drv.cmd_ring_doorbell(func);
    wait_ring_read(mark, ring);
    if (ring < 0) begin
      tb_top.rc.hold_tables[func] = 0;
      tb_top.rc.release_held(0);
      return;
    end

    tb_top.idle(delay);
    @(negedge tb_top.clk);
    tb_top.rc.hold_tables[func] = 0;
    tb_top.rc.release_held(0);
    wait_done_edge(ring, ring_in);
    wait_done_edge(leaf, leaf_in);

    // second read, after the INV
    tb_top.idle(100);
    @(negedge tb_top.clk);
    second_at = clock_edges;
    second    = tb_top.dma.read(2, va, 0, func, PASID);
    tb_top.dma.wait_done(first);
    tb_top.dma.wait_done(second);
    tb_top.drv.wait_status_is(func, value, took, 20000);
    tb_top.idle(300);

    first_mrd = -1;
    for (int i = mark; i < sent.size() && first_mrd < 0; i++)
      if (in_range(sent[i].tlp.addr, old_frame(run), 4096) ||
          in_range(sent[i].tlp.addr, new_frame(run), 4096))
        first_mrd = i;
    second_mrd = -1;
    for (int i = sent_after(ar_edge(second_at, va, 2)); i < sent.size() && second_mrd < 0; i++)
      if (in_range(sent[i].tlp.addr, old_frame(run), 4096) ||
          in_range(sent[i].tlp.addr, new_frame(run), 4096))
        second_mrd = i;
    status = -1;
    for (int i = ring; i < sent.size() && status < 0; i++)
      if (sent[i].tlp.is_mwr() && sent[i].tlp.addr == tb_top.drv.wait_status[func]) status = i;
    if (first_mrd < 0 || second_mrd < 0 || status < 0) begin
      fail($sformatf("run %0d: first MRd %0d, second MRd %0d, status write %0d", run, first_mrd,
                     second_mrd, status));
      return;
    end
    first_in = done_edge(first_mrd);
    if (first_in < 0)
      fail($sformatf("run %0d: no completion for %s", run, sent[first_mrd].tlp.sprint()));
    rewalk   = sent_into(sent_after(second_at), line, 64);

    result.delay  = delay;
    result.gap    = ring_in - leaf_in;
    result.old    = in_range(sent[first_mrd].tlp.addr, old_frame(run), 4096);
    result.walked = rewalk >= 0 && rewalk < second_mrd;
    leaf_note     = result.walked ? "read again" : "not read";
    note($sformatf({"run %0d: delay %0d, ring read out at %0d and in at %0d, leaf line in at %0d, ",
                    "gap %0d, first MRd out at %0d to the %s frame and in at %0d, leaf line ",
                    "%s after the second read, status out at %0d"},
                   run, delay, sent[ring].at, ring_in, leaf_in, result.gap,
                   sent[first_mrd].at, frame_name(result.old), first_in,
                   leaf_note, sent[status].at));

    if (result.old && !(sent[status].at > first_in))
      fail($sformatf("run %0d: WAIT status out at %0d, the old-frame read completed at %0d", run,
                     sent[status].at, first_in));
    if (result.old && !result.walked)
      fail($sformatf("run %0d: the second read did not walk after the old PTE was delivered", run));
    if (!in_range(sent[second_mrd].tlp.addr, new_frame(run), 4096))
      fail($sformatf("run %0d: the second read used the old frame: %s", run,
                     sent[second_mrd].tlp.sprint()));
    stale = sent_into(status + 1, old_frame(run), 4096);
    if (stale >= 0)
      fail($sformatf("run %0d: old frame used at %0d after the WAIT status: %s", run,
                     sent[stale].at, sent[stale].tlp.sprint()));
  endtask

  // ==========================================================================
  // Sweep
  // ==========================================================================

  task automatic run_once(int delay, output run_t result);
    result = '{delay, 0, 0, 0};
    if (runs.size() >= MAX_RUNS) begin
      fail($sformatf("the sweep needed more than %0d runs", MAX_RUNS));
      return;
    end
    if (case_name == "test_cex_flip_lookup") run_flip(delay, result);
    else run_delivery(delay, result);
    runs.push_back(result);
  endtask

  function automatic bit covered(longint gap);
    foreach (runs[i]) if (runs[i].gap == gap) return 1;
    return 0;
  endfunction

  // The old frame is used at small delays and the new one at large ones.
  // Bisection finds the delay where that changes, and the smallest gap of an
  // old-frame run is offset 0, the cycle of the compare or of the delivery.
  // Then every offset from first to last gets its run.
  task automatic sweep(int first, int last, string cycle_name);
    run_t   result;
    int     low;
    int     high;
    int     delay;
    longint low_gap;
    longint boundary;
    longint target;
    int     errors;
    int     order[$];

    errors = error_count;
    low    = 0;
    high   = LAST_DELAY;
    run_once(low, result);
    low_gap = result.gap;
    if (!result.old) fail($sformatf("delay %0d did not use the old frame", low));
    run_once(high, result);
    if (result.old) fail($sformatf("delay %0d still used the old frame", high));
    while (high - low > 1 && error_count == errors) begin
      delay = (low + high) / 2;
      run_once(delay, result);
      if (result.old) begin
        low     = delay;
        low_gap = result.gap;
      end else begin
        high = delay;
      end
    end
    if (error_count != errors) return;

    // one cycle of delay, one less gap
    boundary = low_gap;
    foreach (runs[i]) if (runs[i].old && runs[i].gap < boundary) boundary = runs[i].gap;
    for (int offset = first; offset <= last && error_count == errors; offset++) begin
      target = boundary + offset;
      delay  = low + int'(low_gap - target);
      for (int attempt = 0; attempt < 3 && !covered(target); attempt++) begin
        if (error_count != errors) break;
        run_once(delay < 0 ? 0 : delay, result);
        delay += int'(result.gap - target);
      end
    end
    if (error_count != errors) return;

    // runs in order of gap
    foreach (runs[i]) begin
      int place;
      place = order.size();
      while (place > 0 && runs[order[place - 1]].gap > runs[i].gap) place--;
      order.insert(place, i);
    end
    foreach (order[k]) begin
      run_t  item;
      string leaf_note;
      item      = runs[order[k]];
      leaf_note = "";
      if (case_name != "test_cex_flip_lookup")
        leaf_note = item.walked ? ", leaf line read again" : ", leaf line not read again";
      note($sformatf("offset %0d from %s: delay %0d, gap %0d, %s frame%s", item.gap - boundary,
                     cycle_name, item.delay, item.gap, frame_name(item.old), leaf_note));
      if (item.old != (item.gap >= boundary))
        fail($sformatf("gap %0d used the %s frame against a boundary at gap %0d", item.gap,
                       frame_name(item.old), boundary));
    end
    for (int offset = first; offset <= last; offset++)
      if (!covered(boundary + offset))
        fail($sformatf("no run at offset %0d from %s", offset, cycle_name));
    note($sformatf("%0d runs cover offsets %0d to %0d from %s, the old frame from gap %0d on",
                   runs.size(), first, last, cycle_name, boundary));
  endtask

  // ==========================================================================
  // Run one case
  // ==========================================================================

  initial begin
    longint took;

    case_select("test_cex_flip_lookup");
    tb_top.start(100, 300, TIMEOUT);
    func = tb_top.NF > 1 ? 1 : 0;
    phys = tb_top.drv.alloc_data(64'h40_0000);
    tb_top.drv.setup_pasid_table(func, 16);
    void'(tb_top.drv.add_pasid(func, PASID));
    tb_top.drv.map_page(func, PASID, FILLER_VA, phys + FILLER_PA, PAGE_4K);
    tb_top.drv.cmd_ring_setup(func, 64);
    tb_top.drv.sync(func);

    // first WAIT, fillers to the line end
    tb_top.drv.cmd_wait(func, STATUS - 1, 0);
    tb_top.drv.wait_status_is(func, STATUS - 1, took);
    for (int i = 0; i < 3; i++) push_filler();
    tb_top.drv.cmd_ring_doorbell(func);

    // fixed latencies, no random gaps
    latency_min  = LATENCY;
    latency_max  = LATENCY;
    rx_gap_pct   = 0;
    rx_idle_pct  = 0;
    tx_ready_pct = 100;
    tb_top.dma.pick_pct = 100;
    tb_top.idle(500);

    case (case_name)
      "test_cex_flip_lookup":       sweep(-4, 5, "s");
      "test_cex_clear_at_delivery": sweep(-3, 3, "w+1");
      default: fail($sformatf("no case %s", case_name));
    endcase
    tb_top.finish_test();
  end

endmodule
