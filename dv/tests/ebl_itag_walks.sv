// ============================================================================
// ebl_itag_walks.sv : internal tag answers and walker slots under quarantine
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam addr_t     VA          = 64'h0000_5000_0000_0000;
  localparam int        PASIDS      = 16;
  localparam int        LATENCY_MIN = 100;
  localparam int        LATENCY_MAX = 300;

  // Cycles the block may add to each host round trip of a read it issues:
  // lookup, walker, transmit arbiter, completion checks and R return.
  localparam int        BLOCK_CYCLES = 200;

  // A WAIT after INV_FUNC needs one command-line read and its status write,
  // a read of an uncached page five table reads and its own memory read.
  localparam int        WAIT_TRIPS = 2;
  localparam int        WALK_TRIPS = 6;

  localparam int        ROUND_FUNCS = 8;

  `include "ebl_case_common.svh"

  addr_t phys;

  // ==========================================================================
  // Internal-tag reads at the transmit port
  // ==========================================================================

  longint itag_reads[MAX_FUNCS];
  longint itag_issue[MAX_FUNCS][$];
  longint ring_reads_of[MAX_FUNCS];
  longint table_reads_of[MAX_FUNCS];
  bit     ring_closed[MAX_FUNCS];

  bit watching;

  always @(posedge tb_top.clk) begin
    if (watching && tb_top.rst_n && tb_top.tx_valid && tb_top.tx_ready) begin
      for (int s = 0; s < SEGS; s++) begin
        ebl_tlp tlp;
        int     f;
        if (!tb_top.tx_sop[s]) continue;
        tlp = new();
        tlp.unpack(tb_top.tx_hdr[HDR_W * s +: HDR_W]);
        if (!tlp.is_mrd()) continue;
        f = rid_func(tlp.requester);
        if (f < 0 || f >= MAX_FUNCS) continue;
        if (tlp.addr >= RING_BASE && tlp.addr < RING_END) begin
          ring_reads_of[f]++;
          if (ring_closed[f])
            fail($sformatf("command-line read of function %0d after its reset: %s", f,
                           tlp.sprint()));
        end
        if (tlp.addr >= TABLE_BASE && tlp.addr < TABLE_END) table_reads_of[f]++;
        if (int'(tlp.tag) >= tb_top.NUM_TAGS) begin
          itag_reads[f]++;
          itag_issue[f].push_back(cycle);
        end
      end
    end
  end

  // Internal tags of the function issued within the last sixteen quarantine
  // ticks. Every such tag retired by a reset is still quarantined.
  function automatic int quarantined(int f);
    int count;
    count = 0;
    for (int i = 0; i < itag_issue[f].size(); i++)
      if (cycle - itag_issue[f][i] < 16 * (quarantine_timeout() / TIMEOUT_TICKS)) count++;
    return count;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  `include "ebl_walk_pages.svh"

  // PASID table, PASIDS roots and one page each under its own upper tables
  task automatic tables(int f, int pages);
    tb_top.drv.setup_pasid_table(f, PASIDS);
    for (int p = 0; p < PASIDS; p++) void'(tb_top.drv.add_pasid(f, p));
    for (int p = 0; p < pages; p++)
      tb_top.drv.map_page(f, p % PASIDS, va_of(f, p), pa_of(f, p), PAGE_4K);
    tb_top.drv.sync(f);
  endtask

  // reads of the function that each need a walk of their own
  function automatic void start_walks(int f, int count, int first_page, int first_id);
    for (int i = 0; i < count; i++) begin
      ebl_axi_req req;
      req = tb_top.dma.read((first_id + i) % 256, va_of(f, first_page + i), 0, f,
                            (first_page + i) % PASIDS);
      req.may_error = 1;
    end
  endfunction

  // resets of a group of functions at once
  task automatic reset_group(int funcs[$]);
    foreach (funcs[i]) tb_top.drv.forget_function(funcs[i]);
    foreach (funcs[i]) begin
      automatic int func = funcs[i];
      fork
        begin
          longint took;
          tb_top.ctl.flr(func, took, 20000, 1);
        end
      join_none
    end
    wait fork;
  endtask

  // waits until each function has issued more internal-tag reads than
  // issued, or the limit has passed
  task automatic wait_itag_reads(int funcs[$], longint issued[$], int limit);
    bit     waiting;
    longint begun;
    begun = cycle;
    do begin
      @(posedge tb_top.clk);
      waiting = 0;
      foreach (funcs[i]) if (itag_reads[funcs[i]] == issued[i]) waiting = 1;
    end while (waiting && cycle - begun < limit);
  endtask

  function automatic longint round_trip_bound(int trips);
    return trips * (LATENCY_MAX + BLOCK_CYCLES);
  endfunction

  // ==========================================================================
  // Function reset with a command-line read outstanding
  // ==========================================================================

  // Every VF in turn enables its ring, places a WAIT and writes CMD_TAIL.
  // The host never answers the line read, and the VF is reset 0 to 300
  // cycles after the write. Each reset must end with flr_done and drop the
  // ring, and no assertion of the block may fire.
  task automatic test_ring_tag_reset_answer();
    int     outstanding_resets;
    int     resets;
    addr_t  status[MAX_FUNCS];

    case_begin("test_ring_tag_reset_answer");
    for (int f = 1; f < tb_top.NF; f++) begin
      tb_top.rc.drop_rings[f] = 1;
      allow_event_of(f, ERR_CPL_TIMEOUT);
      status[f] = tb_top.drv.alloc_ring(4096);
      host.write32(status[f], 32'h0);
    end
    outstanding_resets = 0;
    resets = 0;
    for (int pass = 0; pass < 3; pass++) begin
      for (int f = 1; f < tb_top.NF; f++) begin
        longint    took;
        longint    issued;
        int        delay;
        bit [31:0] value;

        ring_closed[f] = 0;
        tb_top.drv.cmd_ring_setup(f, 16);
        tb_top.drv.sync(f);
        issued = ring_reads_of[f];
        tb_top.drv.cmd_push(f, tb_top.drv.make_cmd(CMD_WAIT, 0, status[f], 32'h5A00_0000 + f));
        delay = (pass * 97 + f * 61) % 301;
        tb_top.idle(delay);

        tb_top.drv.forget_function(f);
        tb_top.ctl.flr(f, took, 20000, 1);
        resets++;
        if (took < 0) continue;
        ring_closed[f] = 1;
        if (ring_reads_of[f] != issued) outstanding_resets++;

        // the ring is gone with the reset
        tb_top.drv.reg_read(f, REG_CMD_CTRL, value);
        if (value != 0) fail($sformatf("CMD_CTRL of function %0d is %h after its reset", f, value));
        tb_top.drv.reg_read(f, REG_CMD_HEAD, value);
        if (value != 0) fail($sformatf("CMD_HEAD of function %0d is %h after its reset", f, value));
        tb_top.drv.reg_read(f, REG_CMD_TAIL, value);
        if (value != 0) fail($sformatf("CMD_TAIL of function %0d is %h after its reset", f, value));
      end
    end
    note($sformatf("%0d resets, %0d with a command-line read outstanding", resets,
                   outstanding_resets));
    if (outstanding_resets == 0) fail("no reset found a command-line read outstanding");

    // no WAIT of a dropped ring ever completes
    tb_top.idle(int'(3 * timeout_cycles));
    for (int f = 1; f < tb_top.NF; f++)
      if (host.read32(status[f]) != 0)
        fail($sformatf("WAIT status of the dropped ring of function %0d written", f));
    case_end();
  endtask

  // ==========================================================================
  // Quarantine built up by resets of VFs with unanswered walks
  // ==========================================================================

  // Rounds of ROUND_FUNCS VFs start a walk each, the host never answers its
  // table read, and the VFs are reset. Returns when target internal tags are
  // quarantined or no round adds any.
  task automatic quarantine_tags(int target, int first_vf, int last_vf, output int total);
    int round;
    int next;
    total = 0;
    next  = first_vf;
    for (int f = first_vf; f <= last_vf; f++) tb_top.rc.table_inject[f] = INJ_DROP;
    for (round = 0; round < 64 && total < target; round++) begin
      int     group[$];
      longint issued[$];
      int     added;
      for (int i = 0; i < ROUND_FUNCS; i++) begin
        group.push_back(next);
        next = next == last_vf ? first_vf : next + 1;
      end
      foreach (group[i]) tables(group[i], 1);
      foreach (group[i]) begin
        issued.push_back(itag_reads[group[i]]);
        start_walks(group[i], 1, 0, 2 * group[i]);
      end
      wait_itag_reads(group, issued, 400);
      added = 0;
      foreach (group[i]) added += int'(itag_reads[group[i]] - issued[i]);
      reset_group(group);
      total = 0;
      for (int f = first_vf; f <= last_vf; f++) total += quarantined(f);
      if (added == 0) break;
    end
    note($sformatf("%0d rounds of resets, %0d internal tags quarantined", round, total));
  endtask

  // The PF holds no internal tag while VFs hold all other tags of the pool in
  // quarantine, and eight VFs each start a walk that waits for a tag. The
  // PF's WAIT and its walk must still finish within their round trips.
  task automatic test_walk_slots_tag_wait();
    int         total;
    int         pool;
    int         waiting[$];
    longint     issued[$];
    longint     took;
    longint     begun;
    longint     pf_tables;
    ebl_axi_req pf_read;

    case_begin("test_walk_slots_tag_wait");
    pool = (2 * tb_top.NF > 64) ? (1 << $clog2(2 * tb_top.NF)) : 64;
    if (tb_top.NF < 2 * ROUND_FUNCS + 1) begin
      fail($sformatf("the case needs %0d functions, the build has %0d", 2 * ROUND_FUNCS + 1,
                     tb_top.NF));
      return;
    end
    allow_event(ERR_CPL_TIMEOUT);
    tables(0, 1);
    tb_top.drv.cmd_ring_setup(0, 16);
    tb_top.drv.sync(0);

    // step 1, the pool quarantined but for the tag kept for the PF
    quarantine_tags(pool - 1, 1, tb_top.NF - 1, total);
    if (total < pool - 1)
      fail($sformatf("only %0d of %0d internal tags quarantined", total, pool - 1));

    // step 2, eight VFs each start a walk that waits for a tag
    for (int i = 0; i < ROUND_FUNCS; i++) waiting.push_back(1 + i);
    foreach (waiting[i]) tables(waiting[i], 2);
    foreach (waiting[i]) begin
      issued.push_back(itag_reads[waiting[i]]);
      start_walks(waiting[i], 1, 1, 2 * waiting[i] + 1);
    end
    tb_top.idle(400);
    foreach (waiting[i])
      if (itag_reads[waiting[i]] != issued[i])
        fail($sformatf("function %0d issued a table read with the pool quarantined",
                       waiting[i]));

    // step 3, the PF's WAIT and its five-read walk
    begun = cycle;
    tb_top.drv.inv_func(0);
    tb_top.drv.cmd_wait(0, 32'h0000_5107);
    tb_top.drv.wait_status_is(0, 32'h0000_5107, took, round_trip_bound(WAIT_TRIPS));
    note($sformatf("PF WAIT done %0d cycles after INV_FUNC", cycle - begun));
    pf_tables = table_reads_of[0];
    begun     = cycle;
    pf_read   = tb_top.dma.read(255, va_of(0, 0), 0, 0, 0);
    tb_top.dma.wait_done(pf_read, round_trip_bound(WALK_TRIPS));
    note($sformatf("PF read answered %0d cycles after its AR, %0d table reads", cycle - begun,
                   table_reads_of[0] - pf_tables));
    if (table_reads_of[0] - pf_tables < 5)
      fail($sformatf("%0d table reads of the PF, expected 5", table_reads_of[0] - pf_tables));
    if (!pf_read.done) fail("the PF's read was not answered within its round trips");
    else if (!all_resp(pf_read, AXI_OKAY)) fail("the PF's read was not answered OKAY");

    // the VFs' walks end once their quarantine is over
    for (int f = 1; f < tb_top.NF; f++) tb_top.rc.table_inject[f] = INJ_NONE;
    tb_top.dma.wait_idle();
    case_end();
  endtask

  // ==========================================================================
  // Functions at their own cap holding walks
  // ==========================================================================

  // Two VFs reach their cap of quarantined internal tags and then start
  // walks that wait for a tag of their own. A third function's command-line
  // read and walk must still finish within their round trips.
  task automatic test_walk_slots_own_cap();
    int         capped[$];
    int         other;
    longint     issued[$];
    longint     took;
    longint     begun;
    longint     other_tables;
    ebl_axi_req other_read;

    case_begin("test_walk_slots_own_cap");
    capped = '{1, 2};
    other  = tb_top.NF > 3 ? 3 : 0;
    allow_event(ERR_CPL_TIMEOUT);
    tables(other, 1);
    tb_top.drv.cmd_ring_setup(other, 16);
    tb_top.drv.sync(other);

    // each capped VF runs walks on unanswered table reads until reset
    foreach (capped[i]) tb_top.rc.table_inject[capped[i]] = INJ_DROP;
    for (int round = 0; round < 8; round++) begin
      bit full;
      full = 1;
      foreach (capped[i]) if (quarantined(capped[i]) < INT_TAG_CAP) full = 0;
      if (full) break;
      issued.delete();
      foreach (capped[i]) tables(capped[i], INT_TAG_CAP);
      foreach (capped[i]) begin
        issued.push_back(itag_reads[capped[i]]);
        start_walks(capped[i], INT_TAG_CAP / 2, 0, 16 * capped[i]);
      end
      wait_itag_reads(capped, issued, 400);
      tb_top.idle(100);
      reset_group(capped);
    end
    foreach (capped[i]) begin
      note($sformatf("function %0d holds %0d quarantined internal tags", capped[i],
                     quarantined(capped[i])));
      if (quarantined(capped[i]) < INT_TAG_CAP)
        fail($sformatf("function %0d did not reach its cap of %0d internal tags", capped[i],
                       INT_TAG_CAP));
    end

    // walks of the capped VFs wait for tags of their own
    issued.delete();
    foreach (capped[i]) tables(capped[i], INT_TAG_CAP);
    foreach (capped[i]) begin
      issued.push_back(itag_reads[capped[i]]);
      start_walks(capped[i], INT_TAG_CAP, 0, 16 * capped[i] + 8);
    end
    tb_top.idle(400);
    foreach (capped[i])
      if (itag_reads[capped[i]] != issued[i])
        fail($sformatf("function %0d issued a table read at its cap", capped[i]));

    // the other function's ring and walk go on
    begun = cycle;
    tb_top.drv.inv_func(other);
    tb_top.drv.cmd_wait(other, 32'h0000_CA9E);
    tb_top.drv.wait_status_is(other, 32'h0000_CA9E, took, round_trip_bound(WAIT_TRIPS));
    note($sformatf("WAIT of function %0d done %0d cycles after INV_FUNC", other, cycle - begun));
    other_tables = table_reads_of[other];
    begun        = cycle;
    other_read   = tb_top.dma.read(254, va_of(other, 0), 0, other, 0);
    tb_top.dma.wait_done(other_read, round_trip_bound(WALK_TRIPS));
    note($sformatf("read of function %0d answered %0d cycles after its AR, %0d table reads",
                   other, cycle - begun, table_reads_of[other] - other_tables));
    if (table_reads_of[other] - other_tables < 5)
      fail($sformatf("%0d table reads of function %0d, expected 5",
                     table_reads_of[other] - other_tables, other));
    if (!other_read.done) fail("the read was not answered within its round trips");
    else if (!all_resp(other_read, AXI_OKAY)) fail("the read was not answered OKAY");

    foreach (capped[i]) tb_top.rc.table_inject[capped[i]] = INJ_NONE;
    tb_top.dma.wait_idle();
    case_end();
  endtask

  // ==========================================================================
  // Run one case
  // ==========================================================================

  initial begin
    bit [31:0] timeout;
    case_select("test_walk_slots_tag_wait");
    timeout = case_name == "test_ring_tag_reset_answer" ? 32'h0000_0400 : 32'h0000_2000;
    tb_top.start(LATENCY_MIN, LATENCY_MAX, timeout);
    phys = tb_top.drv.alloc_data(64'h100_0000, 64'h20_0000);
    watching = 1;

    case (case_name)
      "test_ring_tag_reset_answer": test_ring_tag_reset_answer();
      "test_walk_slots_tag_wait":   test_walk_slots_tag_wait();
      "test_walk_slots_own_cap":    test_walk_slots_own_cap();
      default: fail($sformatf("no case %s", case_name));
    endcase
    tb_top.finish_test();
  end

endmodule
