// ============================================================================
// ebl_readpath.sv : read path and translation supply review cases
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int        PASID        = 3;
  localparam addr_t     VA           = 64'h0000_4000_0000_0000;
  localparam bit [31:0] TIMEOUT      = 32'h0000_2000;
  localparam bit [31:0] LONG_TIMEOUT = 32'h0001_0000;

  // Gen5 x16 after 128b/130b coding, in thousandths of a byte per cycle
  localparam int  LINK_MILLI   = 118227;
  localparam int  ROUND_TRIP   = 800;
  localparam int  SPREAD       = 100;
  localparam int  TLP_OVERHEAD = 20;
  localparam real TARGET       = 0.90;

  // A walk is at most five dependent table reads. Each read is given the
  // highest host latency of the case plus this allowance for its way
  // through the block, out and back.
  localparam int WALK_READS     = 5;
  localparam int READ_ALLOWANCE = 100;

  string case_name;
  bit    full;
  int    func_a;
  int    func_b;
  addr_t phys;

  typedef ebl_axi_req req_q[$];

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // VA and PA of page p in the area of function f
  function automatic addr_t va_of(int f, int page);
    return VA + addr_t'(f) * 64'h10_0000_0000 + addr_t'(page) * 4096;
  endfunction

  function automatic addr_t pa_of(int f, int page);
    return phys + addr_t'(f) * 64'h800_0000 + addr_t'(page) * 4096;
  endfunction

  function automatic void map_pages(int f, int first, int count);
    for (int p = first; p < first + count; p++)
      tb_top.drv.map_page(f, PASID, va_of(f, p), pa_of(f, p), PAGE_4K);
  endfunction

  function automatic bit all_okay(req_q reqs);
    foreach (reqs[i]) begin
      if (reqs[i].resp.size() == 0) return 0;
      foreach (reqs[i].resp[j])
        if (reqs[i].resp[j] != AXI_OKAY) return 0;
    end
    return 1;
  endfunction

  task automatic tables(int f);
    tb_top.drv.setup_pasid_table(f, 16);
    void'(tb_top.drv.add_pasid(f, PASID));
  endtask

  task automatic set_timeout(bit [31:0] value);
    tb_top.drv.reg_write(0, REG_CPL_TIMEOUT, value);
    tb_top.drv.sync(0);
  endtask

  function automatic real link_payload();
    return LINK_MILLI / 1000.0 * 64.0 / (64.0 + TLP_OVERHEAD);
  endfunction

  function automatic void link_on();
    link_rate_milli = LINK_MILLI;
    latency_min     = ROUND_TRIP - SPREAD;
    latency_max     = ROUND_TRIP + SPREAD;
    split_pct       = 100;
    shuffle_pct     = 100;
    rready_pct      = 100;
  endfunction

  // one active function gets every tag, block and descriptor
  task automatic own_everything(int f);
    tb_top.drv.reg_write(0, int'(REG_TAG_QUOTA) + 4 * f, tb_top.NUM_TAGS);
    tb_top.drv.reg_write(0, int'(REG_BLK_QUOTA) + 4 * f, tb_top.RDBUF_BYTES / BLK_BYTES);
    tb_top.drv.reg_write(0, int'(REG_DESC_QUOTA) + 4 * f, DESC_NUM);
    tb_top.drv.sync(0);
  endtask

  // Bytes per cycle from the first response to the last, so that a stall
  // anywhere after the first data counts and the cold walks before it do not
  function automatic real stream_rate(req_q reqs);
    longint first;
    longint last;
    longint bytes;
    int     bytes_first;
    if (reqs.size() < 2) return 0.0;
    first = reqs[0].done_cycle;
    last  = 0;
    bytes = 0;
    bytes_first = reqs[0].bytes();
    foreach (reqs[i]) begin
      if (reqs[i].done_cycle < first) begin
        first       = reqs[i].done_cycle;
        bytes_first = reqs[i].bytes();
      end
      if (reqs[i].done_cycle > last) last = reqs[i].done_cycle;
      bytes += reqs[i].bytes();
    end
    if (last <= first) return 0.0;
    return real'(bytes - bytes_first) / real'(last - first);
  endfunction

  // 4 KB reads of f, one per page from first on, or over 16 warm pages
  task automatic page_stream(int f, int first, int count, bit warm, output req_q reqs);
    reqs.delete();
    for (int i = 0; i < count; i++) begin
      int page;
      page = warm ? first + i % 16 : first + i;
      while (tb_top.dma.outstanding() >= 400) @(posedge tb_top.clk);
      reqs.push_back(tb_top.dma.read(i % 128, va_of(f, page), 31, f, PASID));
    end
    tb_top.dma.wait_idle();
  endtask

  // the last table read that function f sent
  function automatic addr_t last_table_read(int f);
    for (int i = tx_log.size() - 1; i >= 0; i--)
      if (tx_log[i].is_mrd() && rid_func(tx_log[i].requester) == f &&
          tx_log[i].addr >= TABLE_BASE && tx_log[i].addr < TABLE_END)
        return tx_log[i].addr;
    return 0;
  endfunction

  // table and ring reads of f at the host, by their internal tags
  function automatic int internal_reads(int f);
    bit tags[int];
    foreach (tb_top.rc.schedule[i])
      if (rid_func(tb_top.rc.schedule[i].tlp.requester) == f &&
          tb_top.rc.schedule[i].tlp.tag >= tb_top.NUM_TAGS)
        tags[int'(tb_top.rc.schedule[i].tlp.tag)] = 1;
    return tags.num();
  endfunction

  // ==========================================================================
  // R13: a queued neighbour install across two epoch flips
  // ==========================================================================

  // The leaf line of a miss is held at the host until the two invalidations
  // of one of its neighbours are fetched, then released at a different
  // offset from their arrival in every round.
  task automatic test_r13_neighbour_two_flips();
    int     rounds;
    int     timed;
    longint begun;
    int     offsets[$] = '{-24, -12, -6, -3, -1, 0, 1, 2, 3, 4, 6, 9, 12, 18, 30, 60};
    rounds = full ? 48 : 16;
    timed  = 0;

    // The tag of a stale walk is quarantined, so its late completion may be
    // logged as unexpected.
    allow_event(ERR_CPL_UNEXPECT);
    latency_min = 200;
    latency_max = 200;
    tb_top.drv.cmd_ring_setup(func_a, 64);
    map_pages(func_a, 0, 1);
    void'(tb_top.dma.read(0, va_of(func_a, 0), 0, func_a, PASID));
    tb_top.dma.wait_idle();

    for (int round = 0; round < rounds; round++) begin
      ebl_axi_req demand;
      ebl_axi_req after[$];
      addr_t      leaf;
      int         first;
      int         victim;
      int         mark;
      int         offset;
      longint     took;
      bit [31:0]  status;
      first  = 64 + 16 * round;
      victim = first + 5;
      offset = offsets[round % offsets.size()];
      status = 32'h0013_0000 + round;
      map_pages(func_a, first, 8);
      leaf = tb_top.drv.entry_addr(func_a, PASID, va_of(func_a, first), 1) & ~addr_t'(63);

      // hold the walk until its leaf line is the read at the host
      tb_top.rc.hold_tables[func_a] = 1;
      demand = tb_top.dma.read(1, va_of(func_a, first), 0, func_a, PASID);
      forever begin
        while (tb_top.rc.held.size() == 0) @(posedge tb_top.clk);
        if ((last_table_read(func_a) & ~addr_t'(63)) == leaf) break;
        tb_top.rc.release_held(0);
        tb_top.idle(2);
      end

      // the neighbour moves, its old entry stays in the held line
      tb_top.drv.map_page(func_a, PASID, va_of(func_a, victim),
                          pa_of(func_a, victim) + 64'h40_0000, PAGE_4K);
      mark = tx_log.size();
      tb_top.drv.cmd_push(func_a,
                          tb_top.drv.make_cmd(CMD_INV_RANGE, PASID, va_of(func_a, victim), 0), 0);
      tb_top.drv.cmd_push(func_a,
                          tb_top.drv.make_cmd(CMD_INV_RANGE, PASID, va_of(func_a, victim), 0), 0);
      tb_top.drv.cmd_wait(func_a, status, 0);

      // Release the line relative to the arrival of the commands. A fetch
      // that waits for an internal tag is not waited for past half a timeout,
      // so that the held line itself cannot time out.
      begun = cycle;
      forever begin
        bit seen;
        seen = 0;
        for (int i = mark; i < tx_log.size(); i++)
          if (tx_log[i].is_mrd() && tx_log[i].addr >= tb_top.drv.cmd_base[func_a] &&
              tx_log[i].addr < tb_top.drv.cmd_base[func_a] + 64 * CMD_BYTES)
            seen = 1;
        if (seen || cycle - begun > timeout_cycles / 2) break;
        @(posedge tb_top.clk);
      end
      if (cycle - begun <= timeout_cycles / 2) timed++;
      tb_top.rc.hold_tables[func_a] = 0;
      tb_top.rc.release_held(latency_min + offset > 0 ? latency_min + offset : 0);

      tb_top.drv.wait_status_is(func_a, status, took, 100000);
      tb_top.dma.wait_done(demand);
      for (int p = first; p < first + 8; p++)
        after.push_back(tb_top.dma.read(2 + p % 8, va_of(func_a, p), 0, func_a, PASID));
      foreach (after[i]) tb_top.dma.wait_done(after[i]);
      if (!all_okay(after))
        fail($sformatf("round %0d: a read after WAIT was not answered OKAY", round));
      note($sformatf("round %0d: line released %0d cycles from the commands, WAIT took %0d", round,
                     offset, took));
    end
    $display("EBL_COVER r13_release %0d of %0d rounds released the line at their offset", timed,
             rounds);
    note($sformatf("%0d completions of stale walks logged as unexpected",
                   count_events(func_a, ERR_CPL_UNEXPECT)));
  endtask

  // ==========================================================================
  // R14: stale walks and the internal tags of their function
  // ==========================================================================

  task automatic test_r14_stale_walk_tags();
    req_q   walks;
    req_q   next;
    longint begun;
    longint took;
    int     rounds;
    int     count;
    rounds = full ? 8 : 4;
    count  = full ? 64 : 16;

    // The tag of a stale walk is still quarantined, so its completion may be
    // logged as unexpected. Those events are counted.
    allow_event(ERR_CPL_UNEXPECT);
    set_timeout(LONG_TIMEOUT);
    tb_top.drv.cmd_ring_setup(func_a, 64);
    for (int i = 0; i < 2 * rounds + count; i++) map_pages(func_a, 512 * i, 1);

    // four INV_PASID a round, each landing on the two walks in flight
    tb_top.rc.table_delay[func_a] = 400;
    for (int round = 0; round < rounds; round++) begin
      longint sent;
      walks.delete();
      sent = tb_top.rc.table_reads_func[func_a];
      for (int w = 0; w < 2; w++)
        walks.push_back(tb_top.dma.read(w, va_of(func_a, 512 * (2 * round + w)), 0, func_a, PASID));
      while (tb_top.rc.table_reads_func[func_a] < sent + 2) @(posedge tb_top.clk);
      for (int i = 0; i < 4; i++) begin
        tb_top.drv.inv_pasid(func_a, PASID);
        tb_top.idle(500);
      end
      tb_top.drv.cmd_wait(func_a, 32'h0014_0000 + round, 0);
      tb_top.drv.wait_status_is(func_a, 32'h0014_0000 + round, took, 2 * timeout_cycles);
      foreach (walks[i]) tb_top.dma.wait_done(walks[i]);
      if (!all_okay(walks)) begin
        fail($sformatf("round %0d: a read under stale walks was not OKAY", round));
        return;
      end
    end
    tb_top.rc.table_delay[func_a] = 0;

    // the function's next misses, all at once
    begun = cycle;
    for (int i = 0; i < count; i++)
      next.push_back(tb_top.dma.read(i % 32, va_of(func_a, 512 * (2 * rounds + i)), 0, func_a,
                                     PASID));
    foreach (next[i]) tb_top.dma.wait_done(next[i]);
    $display("EBL_FIGURE r14_next_misses %0d misses in %0d cycles after %0d stale rounds", count,
             cycle - begun, rounds);
    note($sformatf("%0d completions of stale walks logged as unexpected",
                   count_events(func_a, ERR_CPL_UNEXPECT)));
    if (!all_okay(next)) fail("a miss after the stale walks was not answered OKAY");
  endtask

  // ==========================================================================
  // R15: dead prefetched lines and another function's stream
  // ==========================================================================

  task automatic test_r15_dead_prefetch_lines();
    req_q reqs;
    real  hit_rate;
    real  miss_rate;
    int   buffers;
    int   count;
    buffers = full ? 48 : 16;
    count   = full ? 2000 : 600;
    set_timeout(LONG_TIMEOUT);
    link_on();
    own_everything(func_b);
    map_pages(func_b, 0, 16);
    map_pages(func_b, 4096, count);
    page_stream(func_b, 0, 16, 1, reqs);
    page_stream(func_b, 0, count, 1, reqs);
    hit_rate = stream_rate(reqs);

    // Three leaf lines read in order start a stream whose prefetch runs past
    // the end of the buffer. The lines beyond are mapped but never used.
    for (int b = 0; b < buffers; b++) begin
      map_pages(func_a, 1024 * b, 24 + 8 * PREFETCH_AHEAD + 8);
      for (int p = 0; p < 24; p++)
        void'(tb_top.dma.read(p % 16, va_of(func_a, 1024 * b + p), 31, func_a, PASID));
      tb_top.dma.wait_idle();
    end

    page_stream(func_b, 4096, count, 0, reqs);
    miss_rate = stream_rate(reqs);
    $display("EBL_FIGURE r15_stream_baseline %.1f%% of link payload",
             100.0 * hit_rate / link_payload());
    $display("EBL_FIGURE r15_stream %.1f%% of the TLB-hit baseline after %0d short buffers (target 90%%)",
             hit_rate > 0.0 ? 100.0 * miss_rate / hit_rate : 0.0, buffers);
    if (!all_okay(reqs)) fail("a read of the stream was not answered OKAY");
    if (miss_rate < TARGET * hit_rate)
      fail($sformatf("stream of function %0d at %.1f%% of its TLB-hit baseline, target 90%%",
                     func_b, hit_rate > 0.0 ? 100.0 * miss_rate / hit_rate : 0.0));
  endtask

  // ==========================================================================
  // R16: the TLB-miss stream beside every other function
  // ==========================================================================

  task automatic test_r16_pool_vf63();
    req_q reqs;
    real  hit_rate;
    real  miss_rate;
    real  crowded_rate;
    int   count;
    int   most;
    bit   sampled;
    count = full ? 2000 : 600;
    most  = 0;
    set_timeout(LONG_TIMEOUT);
    link_on();
    own_everything(func_a);
    map_pages(func_a, 0, 16);
    map_pages(func_a, 4096, 2 * count);
    page_stream(func_a, 0, 16, 1, reqs);
    page_stream(func_a, 0, count, 1, reqs);
    hit_rate = stream_rate(reqs);
    page_stream(func_a, 4096, count, 0, reqs);
    miss_rate = stream_rate(reqs);
    if (!all_okay(reqs)) fail("a read of the TLB-miss stream was not answered OKAY");
    $display("EBL_FIGURE r16_baseline %.1f%% of link payload (target 90%%, %0d functions)",
             100.0 * hit_rate / link_payload(), tb_top.NF);
    $display("EBL_FIGURE r16_miss_stream %.1f%% of the TLB-hit baseline (target 90%%)",
             hit_rate > 0.0 ? 100.0 * miss_rate / hit_rate : 0.0);
    if (hit_rate < TARGET * link_payload())
      fail($sformatf("TLB-hit baseline at %.1f%% of the link payload, target 90%%",
                     100.0 * hit_rate / link_payload()));
    if (miss_rate < TARGET * hit_rate)
      fail($sformatf("TLB-miss stream at %.1f%% of the hit stream, target 90%%",
                     hit_rate > 0.0 ? 100.0 * miss_rate / hit_rate : 0.0));

    // pool-limit cover: the streaming function holds more than one internal tag
    fork
      page_stream(func_a, 4096 + count, count / 2, 0, reqs);
      while (tb_top.dma.outstanding() != 0 || !sampled) begin
        int tags;
        tags = internal_reads(func_a);
        if (tags > most) most = tags;
        sampled = 1;
        @(posedge tb_top.clk);
      end
    join
    crowded_rate = stream_rate(reqs);
    $display("EBL_COVER pool_limit function %0d held up to %0d internal tags at once of a %0d-function pool",
             func_a, most, tb_top.NF);
    $display("EBL_FIGURE r16_second_stream %.1f%% of the TLB-hit baseline",
             hit_rate > 0.0 ? 100.0 * crowded_rate / hit_rate : 0.0);
    if (!all_okay(reqs)) fail("a read of the second TLB-miss stream was not answered OKAY");
    if (most < 2)
      fail($sformatf("function %0d never held two internal tags at once at %0d functions", func_a,
                     tb_top.NF));
  endtask

  // ==========================================================================
  // Scattered cold misses after a function reset
  // ==========================================================================

  task automatic test_cold_scatter();
    req_q   reqs;
    longint took;
    longint begun;
    longint last;
    int     misses;
    int     waves;
    int     bound;
    real    per_walk;
    misses = 48;
    set_timeout(LONG_TIMEOUT);
    map_pages(func_a, 0, 1);
    void'(tb_top.dma.read(0, va_of(func_a, 0), 0, func_a, PASID));
    tb_top.dma.wait_idle();
    tb_top.drv.forget_function(func_a);
    tb_top.ctl.flr(func_a, took);
    tables(func_a);
    for (int p = 0; p < misses; p++) map_pages(func_a, 512 * p, 1);
    tb_top.drv.sync(func_a);

    latency_min = 100;
    latency_max = 300;
    begun = cycle;
    for (int p = 0; p < misses; p++)
      reqs.push_back(tb_top.dma.read(p, va_of(func_a, 512 * p), 0, func_a, PASID));
    last = begun;
    foreach (reqs[i]) begin
      tb_top.dma.wait_done(reqs[i]);
      if (reqs[i].done_cycle > last) last = reqs[i].done_cycle;
    end

    // eight walks in parallel, then the data read of the last one
    waves    = (misses + WALKS - 1) / WALKS;
    bound    = ((waves * WALK_READS + 1) * (latency_max + READ_ALLOWANCE)) / misses;
    per_walk = real'(last - begun) / misses;
    $display("EBL_FIGURE cold_scatter %.0f cycles per walk for %0d misses (bound %0d)", per_walk,
             misses, bound);
    if (!all_okay(reqs)) fail("a scattered miss was not answered OKAY");
    if (per_walk > bound)
      fail($sformatf("scattered cold misses took %.0f cycles per walk, bound %0d", per_walk,
                     bound));
  endtask

  // ==========================================================================
  // Run one case
  // ==========================================================================

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "test_r13_neighbour_two_flips";
    full = $test$plusargs("full");
    tb_top.test_name = case_name;
    tb_top.start(100, 300, TIMEOUT);
    func_a = tb_top.NF > 1 ? 1 : 0;
    func_b = tb_top.NF > 2 ? 2 : 0;
    phys = tb_top.drv.alloc_data(64'h2_0000_0000, 64'h20_0000);
    tables(func_a);
    if (func_b != func_a) tables(func_b);
    tb_top.drv.sync(func_a);
    if (func_a == func_b) fail($sformatf("%s needs two VFs", case_name));

    case (case_name)
      "test_r13_neighbour_two_flips": test_r13_neighbour_two_flips();
      "test_r14_stale_walk_tags":     test_r14_stale_walk_tags();
      "test_r15_dead_prefetch_lines": test_r15_dead_prefetch_lines();
      "test_r16_pool_vf63":           test_r16_pool_vf63();
      "test_cold_scatter":            test_cold_scatter();
      default: fail($sformatf("no case %s", case_name));
    endcase
    tb_top.finish_test();
  end

endmodule
