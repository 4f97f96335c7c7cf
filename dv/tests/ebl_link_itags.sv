// ============================================================================
// ebl_link_itags.sv : internal tags across link downs and function resets
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam bit [31:0] TIMEOUT     = 32'h0000_4000;
  localparam addr_t     VA          = 64'h0000_6000_0000_0000;
  localparam int        PASIDS      = 16;
  localparam int        LATENCY_MIN = 100;
  localparam int        LATENCY_MAX = 300;

  // Table reads of the walking function are answered this late while the
  // link goes down and up, so each link down finds them in flight and their
  // completions arrive after the next link up, well inside 2T.
  localparam int        TABLE_DELAY = 3000;

  // cycles the block may add to each host round trip of a read it issues
  localparam int        BLOCK_CYCLES = 200;

  localparam int        LINK_DOWNS   = 5;
  localparam int        FLR_ROUNDS   = 8;

  // the function under test and its neighbours
  localparam int        WALKER = 5;
  localparam int        OTHER  = 9;

  `include "ebl_case_common.svh"

  addr_t phys;
  addr_t data_base[MAX_FUNCS];
  int    serial;

  // ==========================================================================
  // Internal-tag reads at the transmit port
  // ==========================================================================

  longint itag_reads[MAX_FUNCS];
  longint itag_issue[MAX_FUNCS][$];
  longint first_itag_after[MAX_FUNCS];
  longint watch_from[MAX_FUNCS];

  bit watching;

  always @(posedge tb_top.clk) begin
    if (watching && tb_top.rst_n && tb_top.tx_valid && tb_top.tx_ready) begin
      for (int s = 0; s < SEGS; s++) begin
        ebl_tlp tlp;
        int     f;
        if (!tb_top.tx_sop[s]) continue;
        tlp = new();
        tlp.unpack(tb_top.tx_hdr[HDR_W * s +: HDR_W]);
        if (!tlp.is_mrd() || int'(tlp.tag) < tb_top.NUM_TAGS) continue;
        f = rid_func(tlp.requester);
        if (f < 0 || f >= MAX_FUNCS) continue;
        itag_reads[f]++;
        itag_issue[f].push_back(cycle);
        if (watch_from[f] > 0 && first_itag_after[f] < 0) first_itag_after[f] = cycle;
      end
    end
  end

  function automatic longint quarantine_tick();
    return quarantine_timeout() / TIMEOUT_TICKS;
  endfunction

  // Internal tags of the function issued within the last sixteen quarantine
  // ticks. Every such tag retired by a reset is still quarantined.
  function automatic int quarantined(int f);
    int count;
    count = 0;
    for (int i = 0; i < itag_issue[f].size(); i++)
      if (cycle - itag_issue[f][i] < 16 * quarantine_tick()) count++;
    return count;
  endfunction

  function automatic void watch(int f);
    watch_from[f]       = cycle;
    first_itag_after[f] = -1;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  `include "ebl_walk_pages.svh"

  function automatic longint round_trip_bound(int trips);
    return trips * (LATENCY_MAX + BLOCK_CYCLES);
  endfunction

  // PASID table, PASIDS roots and one page each under its own upper tables,
  // and an identity window on PASID 0
  task automatic tables(int f, int pages);
    tb_top.drv.setup_pasid_table(f, PASIDS);
    for (int p = 0; p < PASIDS; p++) void'(tb_top.drv.add_pasid(f, p));
    for (int p = 0; p < pages; p++)
      tb_top.drv.map_page(f, p % PASIDS, va_of(f, p), pa_of(f, p), PAGE_4K);
    tb_top.drv.map_identity(f, 0, data_base[f], 64'h1_0000);
    tb_top.drv.sync(f);
  endtask

  // reads of the function that each need a walk of their own and may end
  // in error at the reset that follows
  function automatic void start_walks(int f, int count, int first_id);
    for (int i = 0; i < count; i++) begin
      ebl_axi_req req;
      req = tb_top.dma.read((first_id + i) % 256, va_of(f, i), 0, f, i % PASIDS);
      req.may_error = 1;
    end
  endfunction

  // waits until the function has issued count internal-tag reads since
  // issued, or the limit has passed
  task automatic wait_itag_reads(int f, longint issued, int count, longint limit);
    longint begun;
    begun = cycle;
    while (itag_reads[f] - issued < count && cycle - begun < limit) @(posedge tb_top.clk);
  endtask

  // every read of the list taken by the block
  task automatic wait_taken(longint limit);
    longint begun;
    begun = cycle;
    while ((tb_top.dma.ar_queue.size() != 0 || tb_top.dma.ar_cur != null) && cycle - begun < limit)
      @(posedge tb_top.clk);
    if (tb_top.dma.ar_queue.size() != 0 || tb_top.dma.ar_cur != null)
      fail("testbench: a DMA read still offered before the link down");
  endtask

  // every response OKAY and the last beat within T plus the drain bound
  task automatic expect_served(ebl_axi_req reqs[$], string what);
    foreach (reqs[i]) begin
      tb_top.dma.wait_done(reqs[i], timeout_cycles + drain_bound + 1000);
      if (!reqs[i].done) begin
        fail($sformatf("%s: %s not answered", what, reqs[i].sprint()));
        continue;
      end
      if (!all_resp(reqs[i], AXI_OKAY))
        fail($sformatf("%s: %s not answered OKAY", what, reqs[i].sprint()));
      if (reqs[i].done_cycle - reqs[i].accept_cycle > timeout_cycles + drain_bound)
        fail($sformatf("%s: %s ended %0d cycles after acceptance, bound %0d", what,
                       reqs[i].sprint(), reqs[i].done_cycle - reqs[i].accept_cycle,
                       timeout_cycles + drain_bound));
    end
  endtask

  // reads that need walks, and identity reads and writes, of one function
  function automatic void traffic(int f, int walks, int first_id, ref ebl_axi_req reqs[$]);
    for (int i = 0; i < walks; i++)
      reqs.push_back(tb_top.dma.read((first_id + i) % 256, va_of(f, i) + 64'h80, 1, f,
                                     i % PASIDS));
    for (int i = 0; i < 4; i++) begin
      reqs.push_back(tb_top.dma.read((first_id + walks + i) % 256,
                                     data_base[f] + addr_t'(i) * 512, 2, f, 0));
      reqs.push_back(tb_top.dma.write((first_id + walks + 4 + i) % 256,
                                      data_base[f] + 64'h8000 + addr_t'(i) * 512, 1, f, 0, -1,
                                      serial++));
    end
  endfunction

  // ==========================================================================
  // Link down and up
  // ==========================================================================

  // The model resets each function alone, because the global registers keep
  // their values.
  task automatic link_down();
    allow_errors(-1);
    drop_events_of(-1);
    for (int f = 0; f < tb_top.NF; f++) reset_registers(f);
    tb_top.ctl.set_link(0);
  endtask

  task automatic link_up(int funcs[$], output longint took);
    tb_top.ctl.wait_link_resets(took);
    foreach (funcs[i]) tb_top.drv.forget_function(funcs[i]);
    tb_top.idle(200);
    tb_top.ctl.set_link(1);
  endtask

  // ==========================================================================
  // Link downs with table reads in flight
  // ==========================================================================

  // The walker's table reads are in flight at every link down, and the link
  // downs follow each other within 16 quarantine ticks. Tags quarantined by a
  // link down count against no cap, so after every link up the walker issues
  // table reads again, and after the last its walks end in time.
  task automatic test_link_itags();
    int         funcs[$];
    int         others[$];
    longint     first_issue;
    longint     first_reads;
    longint     issued;
    longint     took;
    longint     span;
    ebl_axi_req reqs[$];

    case_begin("test_link_itags");
    others = '{0, OTHER};
    funcs  = '{0, WALKER, OTHER};
    allow_event(ERR_CPL_UNEXPECT);
    allow_event(ERR_CPL_TIMEOUT);
    tb_top.rc.table_delay[WALKER] = TABLE_DELAY;

    first_issue = -1;
    first_reads = 0;
    for (int round = 0; round < LINK_DOWNS; round++) begin
      tables(WALKER, INT_TAG_CAP);
      issued = itag_reads[WALKER];
      start_walks(WALKER, INT_TAG_CAP, 16 * round);
      wait_itag_reads(WALKER, issued, INT_TAG_CAP, round_trip_bound(2));
      if (first_issue < 0 && itag_reads[WALKER] > issued)
        first_issue = itag_issue[WALKER][issued];
      note($sformatf("round %0d: %0d table reads of function %0d in flight at the link down",
                     round, itag_reads[WALKER] - issued, WALKER));
      if (round == 0) first_reads = itag_reads[WALKER] - issued;
      if (itag_reads[WALKER] == issued)
        fail($sformatf("round %0d: function %0d issued no table read after link up", round,
                       WALKER));
      else if (itag_reads[WALKER] - issued < first_reads)
        fail($sformatf("round %0d: function %0d issued %0d table reads after link up, %0d before",
                       round, WALKER, itag_reads[WALKER] - issued, first_reads));
      wait_taken(round_trip_bound(1));
      link_down();
      link_up(funcs, took);
      note($sformatf("round %0d: link-down resets took %0d cycles", round, took));
    end

    // the stimulus must fall inside one quarantine
    span = cycle - first_issue;
    note($sformatf("last link up %0d cycles after the first table read, quarantine tick %0d",
                   span, quarantine_tick()));
    if (first_issue < 0 || span >= 16 * quarantine_tick())
      fail("testbench: the link downs did not fall within sixteen quarantine ticks");

    // walks of every function after the last link up
    tb_top.rc.table_delay[WALKER] = 0;
    foreach (funcs[i]) tables(funcs[i], INT_TAG_CAP);
    note($sformatf("function %0d holds %0d internal tags quarantined by link downs", WALKER,
                   quarantined(WALKER)));
    traffic(WALKER, INT_TAG_CAP, 0, reqs);
    foreach (others[i]) traffic(others[i], 2, 64 + 32 * i, reqs);
    expect_served(reqs, "after the last link up");
    tb_top.dma.wait_idle();
    case_end();
  endtask

  // ==========================================================================
  // Function resets with table reads in flight
  // ==========================================================================

  // Tags quarantined by a function reset count against the function's own
  // cap. Once the walker holds eight, its walks wait for the quarantine and
  // issue no table read before the oldest of them has left it, also when a
  // link down follows the resets. The other functions are served meanwhile.
  task automatic flr_cap(string name, bit link_after);
    int         funcs[$];
    int         others[$];
    longint     issued;
    longint     took;
    longint     oldest;
    longint     free_at;
    ebl_axi_req held[$];
    ebl_axi_req reqs[$];
    ebl_axi_req last[$];

    case_begin(name);
    others = '{0, OTHER};
    funcs  = '{0, WALKER, OTHER};
    allow_event(ERR_CPL_UNEXPECT);
    allow_event(ERR_CPL_TIMEOUT);
    tb_top.rc.table_inject[WALKER] = INJ_DROP;

    for (int round = 0; round < FLR_ROUNDS && quarantined(WALKER) < INT_TAG_CAP; round++) begin
      tables(WALKER, INT_TAG_CAP);
      issued = itag_reads[WALKER];
      start_walks(WALKER, INT_TAG_CAP, 16 * round);
      wait_itag_reads(WALKER, issued, INT_TAG_CAP - quarantined(WALKER), round_trip_bound(2));
      tb_top.idle(100);
      tb_top.drv.forget_function(WALKER);
      tb_top.ctl.flr(WALKER, took, 20000, 1);
      note($sformatf("round %0d: %0d table reads in flight at the reset, %0d quarantined", round,
                     itag_reads[WALKER] - issued, quarantined(WALKER)));
    end
    if (quarantined(WALKER) < INT_TAG_CAP) begin
      fail($sformatf("function %0d holds only %0d quarantined internal tags", WALKER,
                     quarantined(WALKER)));
      return;
    end

    // a link down leaves the tags of the resets counted
    if (link_after) begin
      link_down();
      link_up(funcs, took);
      note($sformatf("link-down resets took %0d cycles", took));
    end

    // the walker's walks wait while the others are served
    oldest = itag_issue[WALKER][itag_issue[WALKER].size() - INT_TAG_CAP];
    foreach (others[i]) tables(others[i], INT_TAG_CAP);
    tables(WALKER, INT_TAG_CAP);
    tb_top.rc.table_inject[WALKER] = INJ_NONE;
    watch(WALKER);
    for (int i = 0; i < INT_TAG_CAP; i++) begin
      held.push_back(tb_top.dma.read(128 + i, va_of(WALKER, i), 0, WALKER, i % PASIDS));
      held[i].may_error = 1;
    end
    foreach (others[i]) traffic(others[i], INT_TAG_CAP, 64 + 32 * i, reqs);
    expect_served(reqs, "beside the capped function");
    foreach (held[i]) tb_top.dma.wait_done(held[i], timeout_cycles + drain_bound + 1000);

    // served again once the oldest quarantined tag has left
    free_at = oldest + 16 * quarantine_tick();
    while (cycle < free_at + 2 * quarantine_tick()) @(posedge tb_top.clk);
    tb_top.dma.wait_idle();
    traffic(WALKER, INT_TAG_CAP, 192, last);
    expect_served(last, "after the quarantine");

    // no table read while the cap was held
    note($sformatf("first table read of function %0d %0d cycles after its oldest quarantined tag",
                   WALKER, first_itag_after[WALKER] - oldest));
    if (first_itag_after[WALKER] < 0)
      fail($sformatf("function %0d issued no table read after its quarantine", WALKER));
    else if (first_itag_after[WALKER] < free_at)
      fail($sformatf("function %0d issued a table read %0d cycles after its oldest %s", WALKER,
                     first_itag_after[WALKER] - oldest, "quarantined tag, under sixteen ticks"));
    case_end();
  endtask

  // ==========================================================================
  // Function reset and link down, one after the other
  // ==========================================================================

  // The walker's tags of two function resets stay counted and those of the
  // link down that follows do not. Before and after the link down it may
  // take only the tags its cap leaves beside the counted ones, and after
  // link up it takes at least one.
  task automatic test_mixed_itags();
    int         funcs[$];
    int         others[$];
    longint     issued;
    longint     took;
    longint     counted;
    longint     link_reads;
    longint     after;
    ebl_axi_req reqs[$];
    ebl_axi_req last[$];

    case_begin("test_mixed_itags");
    others = '{0, OTHER};
    funcs  = '{0, WALKER, OTHER};
    allow_event(ERR_CPL_UNEXPECT);
    allow_event(ERR_CPL_TIMEOUT);
    tb_top.rc.table_inject[WALKER] = INJ_DROP;

    // six tags quarantined by two function resets
    counted = 0;
    for (int round = 0; round < 2; round++) begin
      int walks;
      walks = round == 0 ? INT_TAG_CAP / 2 : INT_TAG_CAP / 4;
      tables(WALKER, INT_TAG_CAP);
      issued = itag_reads[WALKER];
      start_walks(WALKER, walks, 8 * round);
      wait_itag_reads(WALKER, issued, walks, round_trip_bound(2));
      counted += itag_reads[WALKER] - issued;
      tb_top.idle(100);
      tb_top.drv.forget_function(WALKER);
      tb_top.ctl.flr(WALKER, took, 20000, 1);
    end

    // tags quarantined by a link down
    tables(WALKER, INT_TAG_CAP);
    issued = itag_reads[WALKER];
    start_walks(WALKER, INT_TAG_CAP, 16);
    wait_itag_reads(WALKER, issued, INT_TAG_CAP, round_trip_bound(2));
    link_reads = itag_reads[WALKER] - issued;
    note($sformatf("%0d tags of function %0d quarantined by its resets, %0d by the link down",
                   counted, WALKER, link_reads));
    if (counted == 0 || counted >= INT_TAG_CAP || link_reads == 0)
      fail("testbench: the resets did not find the table reads they need in flight");
    if (link_reads > INT_TAG_CAP - counted)
      fail($sformatf("function %0d issued %0d table reads beside %0d counted tags", WALKER,
                     link_reads, counted));
    wait_taken(round_trip_bound(1));
    link_down();
    link_up(funcs, took);

    // walks after link up beside the other functions
    foreach (others[i]) tables(others[i], INT_TAG_CAP);
    tables(WALKER, INT_TAG_CAP);
    issued = itag_reads[WALKER];
    start_walks(WALKER, INT_TAG_CAP, 32);
    foreach (others[i]) traffic(others[i], INT_TAG_CAP, 64 + 32 * i, reqs);
    expect_served(reqs, "beside the walker after link up");
    wait_itag_reads(WALKER, issued, INT_TAG_CAP, round_trip_bound(2));
    after = itag_reads[WALKER] - issued;
    note($sformatf("%0d table reads of function %0d after link up", after, WALKER));
    if (after == 0)
      fail($sformatf("function %0d issued no table read after link up with %0d tags counted",
                     WALKER, counted));
    else if (after > INT_TAG_CAP - counted)
      fail($sformatf("function %0d issued %0d table reads after link up beside %0d counted tags",
                     WALKER, after, counted));

    // Table reads are answered again from here, because the walks still
    // waiting for a tag go on after their requests have ended and a later
    // request on the same page joins them.
    tb_top.rc.table_inject[WALKER] = INJ_NONE;

    // served again once every quarantine is over
    tb_top.idle(int'((QUAR_TICKS + 1) * quarantine_tick()));
    tb_top.dma.wait_idle();
    traffic(WALKER, INT_TAG_CAP, 192, last);
    expect_served(last, "after the quarantine");
    case_end();
  endtask

  // ==========================================================================
  // Run one case
  // ==========================================================================

  initial begin
    for (int f = 0; f < MAX_FUNCS; f++) watch_from[f] = 0;
    case_select("test_link_itags");
    tb_top.start(LATENCY_MIN, LATENCY_MAX, TIMEOUT);
    phys = tb_top.drv.alloc_data(64'h100_0000, 64'h20_0000);
    for (int f = 0; f <= OTHER && f < tb_top.NF; f++)
      data_base[f] = tb_top.drv.alloc_data(64'h1_0000);
    watching = 1;

    if (tb_top.NF <= OTHER) fail($sformatf("the case needs %0d functions", OTHER + 1));
    else
      case (case_name)
        "test_link_itags":     test_link_itags();
        "test_flr_itags":      flr_cap(case_name, 0);
        "test_flr_link_itags": flr_cap(case_name, 1);
        "test_mixed_itags":    test_mixed_itags();
        default: fail($sformatf("no case %s", case_name));
      endcase
    tb_top.finish_test();
  end

endmodule
