// ============================================================================
// ebl_itag_stall.sv : internal reads held past their deadline
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int        PASID   = 3;
  localparam addr_t     VA      = 64'h0000_4000_0000_0000;
  localparam bit [31:0] TIMEOUT = 32'h0000_2000;
  localparam bit [31:0] STATUS  = 32'h0000_C0DE;
  localparam int        ENTRIES = 64;
  // fetch state of a line read that holds its tag and waits for its grant
  localparam int        TAGGED  = 1;
  // walker read state of a read that holds its tag and waits for its grant
  localparam int        WALK_TX = 3;

  string case_name;
  int    func_a;
  addr_t phys;
  int    held_from;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic addr_t va_of(int page);
    return VA + addr_t'(func_a) * 64'h10_0000_0000 + addr_t'(page) * 4096;
  endfunction

  function automatic int credits_left();
    return (tb_top.ctl.hdr_limit[FC_NONPOSTED] - tb_top.ctl.hdr_used[FC_NONPOSTED]) %
        (1 << FC_HDR_W);
  endfunction

  // memory reads into [low, high) sent since the credits were held
  function automatic int reads_into(addr_t low, addr_t high);
    int count;
    count = 0;
    for (int i = held_from; i < tx_log.size(); i++)
      if (tx_log[i].is_mrd() && tx_log[i].addr >= low && tx_log[i].addr < high) count++;
    return count;
  endfunction

  // Every non-posted credit is taken by reads of a cached page, and the
  // controller returns none until the case lets it.
  task automatic take_credits(addr_t va);
    ebl_axi_req reads[$];
    tb_top.ctl.hold_returns[FC_NONPOSTED] = 1;
    while (credits_left() != 0) begin
      reads.push_back(tb_top.dma.read(reads.size() % 4, va + 512 * (reads.size() % 8), 3, func_a,
                                      PASID));
      tb_top.dma.wait_done(reads[$]);
    end
    held_from = tx_log.size();
  endtask

  task automatic wait_ring_error(output bit [31:0] status, input longint limit);
    longint begun;
    begun = cycle;
    status = '0;
    while (!status[0] && cycle - begun < limit) begin
      tb_top.idle(200);
      tb_top.drv.reg_read(func_a, REG_CMD_STATUS, status);
    end
  endtask

  // ==========================================================================
  // Command-line read held behind the non-posted credits
  // ==========================================================================

  // The line of an INV_RANGE and a WAIT is fetched on an internal tag that
  // cannot leave. Its deadline stops the ring with a read error and a
  // completion timeout, the read never leaves on the retired tag, and the
  // ring completes both commands once software clears the error.
  task automatic test_ring_read_stall();
    ebl_axi_req req;
    bit [31:0]  status;
    bit [31:0]  head;
    addr_t      ring_lo;
    addr_t      ring_hi;
    longint     rung;
    longint     took;

    tb_top.drv.map_page(func_a, PASID, va_of(0), phys, PAGE_4K);
    tb_top.drv.map_page(func_a, PASID, va_of(1), phys + 4096, PAGE_4K);
    tb_top.drv.cmd_ring_setup(func_a, ENTRIES);
    tb_top.drv.sync(func_a);
    ring_lo = tb_top.drv.cmd_base[func_a];
    ring_hi = ring_lo + addr_t'(ENTRIES) * CMD_BYTES;

    // page 0 is cached before it moves
    req = tb_top.dma.read(0, va_of(0), 3, func_a, PASID);
    tb_top.dma.wait_done(req);
    take_credits(va_of(1));
    tb_top.drv.map_page(func_a, PASID, va_of(0), phys + 64'h8000, PAGE_4K);

    expect_event(func_a, ERR_CPL_TIMEOUT);
    tb_top.drv.inv_range(func_a, PASID, va_of(0), 0);
    tb_top.drv.cmd_wait(func_a, STATUS, 0);
    rung = cycle;

    // the line read ends at its deadline, unsent
    wait_ring_error(status, 2 * timeout_cycles);
    if (!status[0]) begin
      fail($sformatf("ring not stopped %0d cycles after the commands were rung",
                     2 * timeout_cycles));
      return;
    end
    note($sformatf("ring stopped %0d cycles after the commands were rung", cycle - rung));
    if (status[3:1] != 3'(CMD_ERR_READ))
      fail($sformatf("CMD_STATUS %h, expected a read error", status));
    tb_top.drv.reg_read(func_a, REG_CMD_HEAD, head);
    if (head != 0) fail($sformatf("CMD_HEAD %0d, expected the INV_RANGE at 0", head));
    if (reads_into(ring_lo, ring_hi) != 0) fail("a command-line read left without credits");

    // credits return, and the read of the retired tag never leaves
    tb_top.ctl.hold_returns[FC_NONPOSTED] = 0;
    tb_top.idle(int'(timeout_cycles / 2));
    if (reads_into(ring_lo, ring_hi) != 0)
      fail("a command-line read left while the ring was stopped");
    if (host.read32(tb_top.drv.wait_status[func_a]) == STATUS)
      fail("WAIT completed while the ring was stopped");

    // the error is cleared, the line is read again and both commands complete
    tb_top.drv.reg_write(func_a, REG_CMD_STATUS, 32'h1);
    tb_top.drv.wait_status_is(func_a, STATUS, took, timeout_cycles);
    note($sformatf("WAIT done %0d cycles after the error was cleared", took));
    if (reads_into(ring_lo, ring_hi) != 1)
      fail($sformatf("%0d command-line reads after the error was cleared, expected 1",
                     reads_into(ring_lo, ring_hi)));

    // the invalidation took the old translation
    req = tb_top.dma.read(1, va_of(0), 3, func_a, PASID);
    tb_top.dma.wait_done(req);
    if (req.all_slverr()) fail("the read of the moved page was answered SLVERR");
  endtask

  // ==========================================================================
  // Table reads held behind the non-posted credits
  // ==========================================================================

  // Two cold misses on different leaf lines walk on internal tags that
  // cannot leave. Each walk faults at its read's deadline, no table read
  // leaves on a retired tag after the credits return, and the pages then
  // translate.
  task automatic test_walk_read_stall();
    localparam int COLD = 'h300;
    ebl_axi_req req;
    ebl_axi_req cold[2];
    longint     held_reads;

    tb_top.drv.map_page(func_a, PASID, va_of(0), phys, PAGE_4K);
    for (int i = 0; i < 2; i++)
      tb_top.drv.map_page(func_a, PASID, va_of(COLD + 64 * i),
                          phys + 64'h1_0000 + addr_t'(i) * 4096, PAGE_4K);
    tb_top.drv.sync(func_a);
    allow_event_of(func_a, ERR_CPL_TIMEOUT);

    req = tb_top.dma.read(0, va_of(0), 3, func_a, PASID);
    tb_top.dma.wait_done(req);
    take_credits(va_of(0));
    held_reads = tb_top.rc.table_reads_func[func_a];

    // both walks need a table read that cannot be sent
    table_read_fails[func_a] = 1;
    for (int i = 0; i < 2; i++) begin
      cold[i] = tb_top.dma.read(4 + i, va_of(COLD + 64 * i), 0, func_a, PASID);
      while (!cold[i].accepted) @(posedge tb_top.clk);
    end
    table_read_fails[func_a] = 0;

    foreach (cold[i]) begin
      tb_top.dma.wait_done(cold[i], 3 * timeout_cycles);
      if (!cold[i].all_slverr())
        fail($sformatf("cold read %0d behind the unsent table read was not answered SLVERR", i));
    end
    note($sformatf("cold reads answered %0d and %0d cycles after acceptance",
                   cold[0].first_resp_cycle - cold[0].accept_cycle,
                   cold[1].first_resp_cycle - cold[1].accept_cycle));
    if (tb_top.rc.table_reads_func[func_a] != held_reads)
      fail("a table read left without credits");

    // credits return, and no table read of a retired tag leaves
    tb_top.ctl.hold_returns[FC_NONPOSTED] = 0;
    tb_top.idle(int'(timeout_cycles / 2));
    if (tb_top.rc.table_reads_func[func_a] != held_reads)
      fail($sformatf("%0d table reads left after their walks had ended",
                     tb_top.rc.table_reads_func[func_a] - held_reads));

    // the pages translate again
    for (int i = 0; i < 2; i++) begin
      req = tb_top.dma.read(6 + i, va_of(COLD + 64 * i), 1, func_a, PASID);
      tb_top.dma.wait_done(req, 20000);
      if (req.all_slverr()) fail($sformatf("cold page %0d did not translate after the stall", i));
    end
  endtask

  // ==========================================================================
  // Credit returned between a line read's deadline and its timeout answer
  // ==========================================================================

  // One non-posted credit comes back a set number of cycles after the tag of
  // a waiting line read falls due, one delay per try. The read must not be
  // sent on the tag in any try, and each try ends with a read error that is
  // cleared before the next.
  task automatic test_ring_grant_window();
    localparam int TRIES = 24;
    ebl_axi_req req;
    bit [31:0]  status;
    bit [31:0]  head;
    int         tag;
    longint     due;
    longint     answered;

    tb_top.drv.map_page(func_a, PASID, va_of(0), phys, PAGE_4K);
    tb_top.drv.cmd_ring_setup(func_a, ENTRIES);
    tb_top.drv.sync(func_a);
    req = tb_top.dma.read(0, va_of(0), 3, func_a, PASID);
    tb_top.dma.wait_done(req);
    take_credits(va_of(0));

    for (int delay = TRIES - 1; delay >= 0; delay--) begin
      expect_event(func_a, ERR_CPL_TIMEOUT);
      tb_top.drv.inv_pasid(func_a, PASID);

      // the line read waits with its tag until the tag falls due
      tag = -1;
      for (int i = 0; i < 20000 && tag < 0; i++) begin
        @(posedge tb_top.clk);
        if (tb_top.dut.u_inval.u_fetch.state[func_a] == TAGGED)
          tag = int'(tb_top.dut.u_inval.u_fetch.tag[func_a]);
      end
      if (tag < 0) begin
        fail($sformatf("try %0d: no line read waits with a tag", delay));
        return;
      end
      while (!tb_top.dut.u_dma_req.u_tags.pending[tag] &&
             tb_top.dut.u_inval.u_fetch.state[func_a] == TAGGED)
        @(posedge tb_top.clk);
      due = cycle;

      // one credit comes back
      repeat (delay) @(posedge tb_top.clk);
      tb_top.ctl.hdr_limit[FC_NONPOSTED] = (tb_top.ctl.hdr_limit[FC_NONPOSTED] + 1) %
          (1 << FC_HDR_W);
      answered = -1;
      for (int i = 0; i < 200 && answered < 0; i++) begin
        @(posedge tb_top.clk);
        if (tb_top.dut.u_inval.u_fetch.cpl_valid && tb_top.dut.u_inval.u_fetch.cpl_tag == tag)
          answered = cycle;
      end

      wait_ring_error(status, 2 * timeout_cycles);
      if (!status[0] || status[3:1] != 3'(CMD_ERR_READ))
        fail($sformatf("try %0d: CMD_STATUS %h, expected a read error", delay, status));
      for (int i = held_from; i < tx_log.size(); i++) begin
        if (tx_log[i].is_mrd() && int'(tx_log[i].tag) == tag) begin
          fail($sformatf({"credit back %0d cycles after the deadline: line read sent on tag %0d ",
                          "%0d cycles after the deadline, timeout answer after %0d"},
                         delay, tag, tx_log[i].stamp - due, answered - due));
          return;
        end
      end

      // the error is cleared and the line is read again on the returned credit
      tb_top.drv.reg_write(func_a, REG_CMD_STATUS, 32'h1);
      head = 0;
      for (int i = 0; i < 50 && head != tb_top.drv.cmd_tail[func_a]; i++) begin
        tb_top.idle(100);
        tb_top.drv.reg_read(func_a, REG_CMD_HEAD, head);
      end
      if (head != tb_top.drv.cmd_tail[func_a]) begin
        fail($sformatf("try %0d: CMD_HEAD %0d, expected %0d", delay, head,
                       tb_top.drv.cmd_tail[func_a]));
        return;
      end
      held_from = tx_log.size();
    end
    note($sformatf("%0d tries, the timeout answer came %0d cycles after the tag fell due", TRIES,
                   answered - due));
  endtask

  // ==========================================================================
  // Credit returned between a table read's deadline and its timeout answer
  // ==========================================================================

  // The same sweep for the walker. Each try walks a page of a new 2 MB
  // region, so its leaf-line read is the one held, and its request must
  // fault without the read being sent. One try issues its request a few
  // cycles before a tick, so that the request is answered a tick before the
  // deadline of its table read.
  task automatic test_walk_grant_window();
    localparam int TRIES     = 24;
    localparam int SLOTS     = 12;
    localparam int EARLY_TRY = 12;
    // cycles left in the tick when the early try's request is issued
    localparam int EARLY_LEAD = 6;
    ebl_axi_req req;
    ebl_axi_req cold;
    int         tag;
    int         early;
    longint     begun;
    longint     due;
    longint     answered;

    early = 0;
    tb_top.drv.map_page(func_a, PASID, va_of(0), phys, PAGE_4K);
    for (int t = 0; t < TRIES; t++)
      tb_top.drv.map_page(func_a, PASID, va_of(512 * (t + 1)), phys + 64'h1_0000, PAGE_4K);
    tb_top.drv.sync(func_a);
    req = tb_top.dma.read(0, va_of(0), 3, func_a, PASID);
    tb_top.dma.wait_done(req);
    take_credits(va_of(0));

    for (int delay = TRIES - 1; delay >= 0; delay--) begin
      expect_event(func_a, ERR_CPL_TIMEOUT);
      if (delay == EARLY_TRY)
        while (tb_top.dut.u_dma_req.u_regs.divider != EARLY_LEAD) @(posedge tb_top.clk);
      table_read_fails[func_a] = 1;
      cold = tb_top.dma.read(1, va_of(512 * (delay + 1)), 0, func_a, PASID);
      while (!cold.accepted) @(posedge tb_top.clk);
      table_read_fails[func_a] = 0;

      // a table read of the walk waits with its tag until the tag falls due
      tag = -1;
      for (int i = 0; i < 20000 && tag < 0; i++) begin
        @(posedge tb_top.clk);
        for (int s = 0; s < SLOTS; s++)
          if (tb_top.dut.u_walker.u_reader.state_q[s] == WALK_TX &&
              int'(tb_top.dut.u_walker.u_reader.slot_func[s]) == func_a)
            tag = int'(tb_top.dut.u_walker.u_reader.tag_q[s]);
      end
      if (tag < 0) begin
        fail($sformatf("try %0d: no table read waits with a tag", delay));
        return;
      end

      // The request's deadline counts from its acceptance and the read's from
      // its tag's take. When a tick boundary falls between the two, the
      // request is answered SLVERR a tick before the read's deadline, and the
      // read may still leave until then, so the sweep waits for the tag.
      begun = cycle;
      while (!tb_top.dut.u_dma_req.u_tags.pending[tag] && cycle - begun < 2 * timeout_cycles)
        @(posedge tb_top.clk);
      if (!tb_top.dut.u_dma_req.u_tags.pending[tag]) begin
        fail($sformatf("try %0d: tag %0d of the held table read never fell due", delay, tag));
        return;
      end
      due = cycle;
      if (cold.done) early++;
      if (delay == EARLY_TRY && !cold.done)
        fail($sformatf("try %0d: the request was not answered before its table read fell due",
                       delay));

      // one credit comes back
      repeat (delay) @(posedge tb_top.clk);
      tb_top.ctl.hdr_limit[FC_NONPOSTED] = (tb_top.ctl.hdr_limit[FC_NONPOSTED] + 1) %
          (1 << FC_HDR_W);
      answered = -1;
      for (int i = 0; i < 200 && answered < 0; i++) begin
        @(posedge tb_top.clk);
        if (tb_top.dut.u_walker.u_reader.icpl.valid &&
            tb_top.dut.u_walker.u_reader.icpl.tag == tag)
          answered = cycle;
      end

      tb_top.dma.wait_done(cold, 2 * timeout_cycles);
      if (!cold.all_slverr())
        fail($sformatf("try %0d: the held walk's read was not answered SLVERR", delay));
      for (int i = held_from; i < tx_log.size(); i++) begin
        if (tx_log[i].is_mrd() && int'(tx_log[i].tag) == tag) begin
          fail($sformatf({"credit back %0d cycles after the deadline: table read sent on tag %0d ",
                          "%0d cycles after the deadline, timeout answer after %0d"},
                         delay, tag, tx_log[i].stamp - due, answered - due));
          return;
        end
      end

      // the unused credit is taken again by a read of the cached page
      if (credits_left() != 0) begin
        req = tb_top.dma.read(2, va_of(0), 3, func_a, PASID);
        tb_top.dma.wait_done(req);
      end
      held_from = tx_log.size();
    end
    note($sformatf({"%0d tries, the timeout answer came %0d cycles after the tag fell due, ",
                    "%0d requests were answered before it"}, TRIES, answered - due, early));
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "test_ring_read_stall";
    tb_top.test_name = case_name;
    // the grant window case runs at the shortest timeout, with latencies that
    // keep a cold walk well inside it
    if (case_name inside {"test_ring_grant_window", "test_walk_grant_window"})
      tb_top.start(20, 60, CPL_TIMEOUT_MIN);
    else tb_top.start(100, 300, TIMEOUT);
    func_a = tb_top.NF > 1 ? 1 : 0;
    phys = tb_top.drv.alloc_data(64'h10_0000, 64'h10_0000);
    tb_top.drv.setup_pasid_table(func_a, 16);
    void'(tb_top.drv.add_pasid(func_a, PASID));
    tb_top.drv.sync(func_a);

    case (case_name)
      "test_ring_read_stall": test_ring_read_stall();
      "test_walk_read_stall": test_walk_read_stall();
      "test_ring_grant_window": test_ring_grant_window();
      "test_walk_grant_window": test_walk_grant_window();
      default: fail($sformatf("no case %s", case_name));
    endcase
    tb_top.finish_test();
  end

endmodule
