// ============================================================================
// ebl_xlate_cases.svh : test sequence of the translation testbench
// ============================================================================

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    xlate.req_valid = 0;
    xlate.cancel_valid = 0;
    inv.valid = 0;
    inv.epoch = '0;
    regs.req_valid = 0;
    func_state.link_up = 1;
    func_state.bme = '1;
    func_state.mps = '0;
    func_state.mrrs = '0;
    func_state.msix_en = '0;
    func_state.msix_mask = '0;
    func_state.rid = '0;
    func_state.quiesce = '0;
    itag.gnt = 0;
    icpl.valid = 0;
    tx.gnt = 0;
    tx.done = '0;
    for (int f = 0; f < NF; f++) begin
      tags_held[f]   = 0;
      pasid_table[f] = alloc_page();
    end
    repeat (4) @(negedge clk);
    rst_n = 1;
    for (int f = 0; f < 3; f++) begin
      reg_write(f, REG_PASID_BASE_LO, 32'(pasid_table[f]));
      reg_write(f, REG_PASID_BASE_HI, 32'(pasid_table[f] >> 32));
      reg_write(f, REG_PASID_SIZE, 8);
    end

    // Cold misses 2 MB apart, each one leaf line of its own, all at once.
    // A walk slot is one of the WALK_CAP walks the function may hold.
    if (SCATTER > 0) begin
      longint start;
      longint stop;
      int slot_cycles;
      for (int i = 0; i < SCATTER; i++) map(1, 9, 64'h80000 + 512 * i, 64'h90000 + i, 0, 1, 1);
      start = cycle;
      for (int i = 0; i < SCATTER; i++) lookup(i, 1, 9, 64'h80000 + 512 * i, 0);
      drain();
      stop = cycle;
      slot_cycles = int'((stop - start) * WALK_CAP / SCATTER);
      $display(
          "SCATTER misses=%0d latency=%0d..%0d cycles=%0d per_walk=%0d per_walk_slot=%0d reads=%0d",
          SCATTER, RTT, RTT + RTT_JITTER, stop - start, (stop - start) / SCATTER, slot_cycles,
          reads);
      $display("EBL_MEASURE scatter_walk_slot %0d cycles %0d", slot_cycles, 5 * (RTT + RTT_JITTER));
      if (slot_cycles > 5 * (RTT + RTT_JITTER))
        fail($sformatf("%0d cycles per walk slot, above five dependent reads", slot_cycles));
      if (errors == 0) $display("EBL_TEST_PASS");
      $finish;
    end

    if (SEQ_PAGES > 0) begin
      longint start;
      longint stop;
      for (int i = 0; i < SEQ_PAGES + 8; i++) map(1, 5, 64'h40000 + i, 64'h80000 + i, 0, 1, 1);
      start = cycle;
      for (int i = 0; i < SEQ_PAGES; i++) begin
        longint due;
        due = start + 35 * i;
        while (cycle < due) @(negedge clk);
        translate(i % 200, 1, 5, 64'h40000 + i, 0);
      end
      stop = cycle;
      $display("SEQ pages=%0d cycles=%0d ideal=%0d ratio=%0.3f reads=%0d", SEQ_PAGES, stop - start,
               35 * SEQ_PAGES, real'(35 * SEQ_PAGES) / real'(stop - start), reads);
      if (errors == 0) $display("EBL_TEST_PASS");
      $finish;
    end

    // Prefetch cap reached through the other user of the pool. The ring
    // unit's tags are modelled by ring_tags, which raises func_pf_full alone
    // at seven tags of the function.
    if (PREFETCH_CAP_CASE) begin
      longint waited;
      longint held_addr;
      int     grants_then;
      int     hits_then;
      for (int i = 0; i < 64; i++) begin
        map(0, 2, 64'h5000 + i, 64'h6000 + i, 0, 1, 1);
        map(0, 3, 64'h7000 + i, 64'h8000 + i, 0, 1, 1);
      end

      // stream start with the prefetch grant held back
      hold_prefetch_gnt[0] = 1;
      translate(0, 0, 2, 64'h5000, 0);
      translate(1, 0, 2, 64'h5008, 0);
      waited = 0;
      while (!(itag.req_valid && itag.req_prefetch && itag.req_func == 0) && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= 2000) fail("no prefetch tag request after two lines in a row");
      held_addr = longint'(itag.req_addr);
      repeat (20) @(negedge clk);
      if (!(itag.req_valid && itag.req_prefetch && longint'(itag.req_addr) == held_addr))
        fail("prefetch tag request not held while its grant waits");

      // ring tag brings the function to seven
      ring_tags[0] = INT_TAG_CAP - 1;
      repeat (4) @(negedge clk);
      if (!withdrawn.exists(held_addr))
        fail($sformatf("prefetch tag request of line %h kept at the prefetch cap", held_addr));
      if (itag.func_full[0] || !itag.func_pf_full[0])
        fail("function not at the prefetch cap alone");

      // The grant is released while the cap holds, so any prefetch request
      // made now would be granted and caught.
      hold_prefetch_gnt[0] = 0;
      repeat (200) @(negedge clk);
      ring_tags[0] = 0;
      waited = 0;
      while (!asked_again.exists(held_addr) && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (!asked_again.exists(held_addr))
        fail($sformatf("withdrawn prefetch of line %h not asked for again", held_addr));
      repeat (4 * (RTT + RTT_JITTER)) @(negedge clk);
      for (int line = 2; line < 2 + PREFETCH_AHEAD; line++) begin
        hits_then = count_of(prefetch_hits, 0);
        translate(line, 0, 2, 64'h5000 + 8 * line, 0);
        if (count_of(prefetch_hits, 0) == hits_then)
          fail($sformatf("line %0d of the first stream was not prefetched", line));
      end
      $display("[%0d] prefetch withdrawn at the prefetch cap done, %0d withdrawn, reads %0d",
               cycle, withdrawals, reads);

      // demand walk at the prefetch cap
      waited = 0;
      while ((tags_held[0] != 0 || itag.req_valid) && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= 2000) fail("tags of the first stream not returned");
      ring_tags[0] = INT_TAG_CAP - 1;
      hold_demand_gnt[0] = 1;
      grants_then = count_of(prefetch_grants, 0);
      fork
        translate(10, 0, 3, 64'h7000, 0);
        begin
          waited = 0;
          while (!(itag.req_valid && !itag.req_prefetch && itag.req_func == 0) && waited < 2000)
          begin
            @(negedge clk);
            waited++;
          end
          if (waited >= 2000) fail("no demand tag request at the prefetch cap");
          repeat (50) @(negedge clk);
          if (!(itag.req_valid && !itag.req_prefetch && itag.req_func == 0))
            fail("demand tag request not held at the prefetch cap");
          if (itag.func_full[0] || !itag.func_pf_full[0])
            fail("function not at the prefetch cap alone while its demand request waits");
          hold_demand_gnt[0] = 0;
        end
      join

      // second stream waits at the cap
      translate(11, 0, 3, 64'h7008, 0);
      repeat (200) @(negedge clk);
      if ((u_walker.u_reader.waiting >> WALKS) == 0)
        fail("no prefetch waiting at the prefetch cap");
      if (count_of(prefetch_grants, 0) != grants_then)
        fail("prefetch granted at the prefetch cap");
      ring_tags[0] = 0;
      repeat (4 * (RTT + RTT_JITTER)) @(negedge clk);
      if (count_of(prefetch_grants, 0) == grants_then)
        fail("no prefetch after the prefetch cap fell");
      for (int line = 2; line < 2 + PREFETCH_AHEAD; line++) begin
        hits_then = count_of(prefetch_hits, 0);
        translate(10 + line, 0, 3, 64'h7000 + 8 * line, 0);
        if (count_of(prefetch_hits, 0) == hits_then)
          fail($sformatf("line %0d of the second stream was not prefetched", line));
      end
      $display("[%0d] demand walk at the prefetch cap done, %0d asked again, %0d prefetch grants",
               cycle, asked_again.size(), count_of(prefetch_grants, 0));

      repeat (20) @(negedge clk);
      if (u_tlb.u_tlb_chk.failures != 0) fail("TLB checker");
      if (u_walker.u_walker_chk.failures != 0) fail("walker checker");
      if (u_ctx.u_ctx_cache_chk.failures != 0) fail("context checker");
      if (errors == 0) $display("EBL_TEST_PASS");
      $finish;
    end

    // identity and non-identity pages of every size, faults
    for (int i = 0; i < 64; i++) map(0, 1, 64'h100 + i, 64'h100 + i, 0, 1, 1);
    map(0, 1, 64'h2000, 64'h7000, 1, 1, 1);
    map(0, 1, 64'h40000, 64'h3_0000, 2, 1, 0);
    map(1, 2, 64'h300, 64'h1234, 0, 0, 1);
    map(1, 2, 64'h301, 64'h1235, 0, 1, 1, 64'h40);  // reserved bit
    map(1, 2, 64'h2010, 64'h5011, 1, 1, 1);  // 64K with low address bits set
    for (int i = 0; i < 64; i++) translate(i, 0, 1, 64'h100 + i, i % 2);
    for (int i = 0; i < 16; i++) translate(70, 0, 1, 64'h2000 + i, 0);
    translate(71, 0, 1, 64'h40000 + 77, 0);
    translate(72, 0, 1, 64'h40000 + 78, 1);
    translate(73, 1, 2, 64'h300, 0);
    translate(74, 1, 2, 64'h300, 1);
    translate(75, 1, 2, 64'h301, 0);
    translate(76, 1, 2, 64'h302, 0);
    translate(77, 1, 2, 64'h2010, 0);
    translate(78, 1, 3, 64'h300, 0);  // PASID entry invalid
    translate(79, 1, 300, 64'h300, 0);  // PASID out of range
    translate(80, 2, 1, 64'h300, 0);  // empty table
    $display("[%0d] basic done, reads %0d", cycle, reads);

    // a prefetched line with a bad PTE faults only its own page
    for (int i = 0; i < 64; i++)
    map(0, 4, 64'h8000 + i, 64'h9000 + i, 0, 1, 1, (i == 21) ? 64'h80 : 0);
    for (int i = 0; i < 64; i++) translate(100 + (i % 50), 0, 4, 64'h8000 + i, 0);
    $display("[%0d] prefetch pass done, reads %0d", cycle, reads);

    // neighbour fill: the other valid PTEs of the line, of its own PASID only
    for (int i = 0; i < 8; i++) begin
      map(0, 6, 64'h9000 + i, 64'hC000 + i, 0, 1, i != 6, (i == 3) ? 64'h80 : 0);
      map(0, 7, 64'h9000 + i, 64'hD000 + i, 0, 1, 1);
    end
    neighbour_installs.delete();
    translate(60, 0, 6, 64'h9000, 0);
    repeat (30) @(negedge clk);
    begin
      bit seen[longint];
      foreach (neighbour_installs[i]) begin
        automatic install_t n = neighbour_installs[i];
        automatic ref_t r = ref_walk(n.f, n.pasid, n.vpn, 0);
        if (n.f != 0 || n.pasid != 6 || n.vpn[63:3] != 64'h9000 >> 3 || n.vpn == 64'h9000)
          fail($sformatf("neighbour install of f %0d PASID %0d vpn %h", n.f, n.pasid, n.vpn));
        else if (!ref_installable(0, 6, n.vpn) || n.pfn != r.pfn)
          fail($sformatf(
               "neighbour vpn %h installed with pfn %h, expected %s %h",
               n.vpn,
               n.pfn,
               r.fault.name(),
               r.pfn
               ));
        seen[n.vpn] = 1;
      end
      for (int i = 1; i < 8; i++)
      if (ref_installable(0, 6, 64'h9000 + i) != seen.exists(64'h9000 + i))
        fail($sformatf(
             "neighbour vpn %h installed %0d times", 64'h9000 + i, seen.exists(64'h9000 + i)));
      if (seen.size() != 6) fail($sformatf("%0d neighbours installed, expected 6", seen.size()));
    end
    begin
      automatic longint reads_then = reads;
      for (int i = 1; i < 8; i++) begin
        lane0_hit.delete(61);
        translate(61, 0, 6, 64'h9000 + i, 0);
        if (ref_installable(0, 6, 64'h9000 + i) && !lane0_hit.exists(61))
          fail($sformatf("vpn %h missed the TLB after its line was used", 64'h9000 + i));
      end
      if (reads != reads_then) fail("a neighbour of a used line was read again");
      lane0_hit.delete(62);
      translate(62, 0, 7, 64'h9001, 0);
      if (lane0_hit.exists(62)) fail("a page of another PASID hit a neighbour install");
    end
    $display("[%0d] neighbour fill done, reads %0d", cycle, reads);

    // Two invalidations of the function while the install of page 5 of a used
    // line is queued: nothing of the function is installed after the first.
    for (int i = 0; i < 8; i++) map(0, 6, 64'hA000 + i, 64'hE000 + i, 0, 1, 1);
    neighbour_installs.delete();
    fork
      translate(63, 0, 6, 64'hA000, 0);
      begin
        while (!(walk.rsp_valid && walk.rsp_neighbour && walk.rsp_vpn == VPN_W'(64'hA001)))
        @(posedge clk);
        map(0, 6, 64'hA005, 64'hF005, 0, 1, 1);
        @(negedge clk);
        // the first invalidation is raised here so that the fence starts with it
        if (!u_walker.neighbour_held[0]) fail("no neighbour install queued at the invalidation");
        neighbour_fence = 1;
        neighbour_fence_func = 0;
        inv.valid = 1;
        inv.kind = INV_RANGE;
        inv.func = 0;
        inv.pasid = 6;
        inv.vpn = VPN_W'(64'hA005);
        inv.order = 0;
        @(negedge clk);
        inv.valid = 0;
        inv.epoch[0] = !inv.epoch[0];
        invalidate(INV_RANGE, 0, 6, 64'hA005, 0);
      end
    join
    repeat (20) @(negedge clk);
    neighbour_fence = 0;
    foreach (neighbour_installs[i])
    if (neighbour_installs[i].vpn == 64'hA005) fail("the invalidated page was installed");
    translate(64, 0, 6, 64'hA005, 0);
    translate(65, 0, 6, 64'hA006, 0);
    $display("[%0d] neighbour invalidation done, %0d installed", cycle, neighbour_installs.size());

    // Short sequential buffers leave prefetched lines that are never used.
    // Another function's stream must still be prefetched.
    for (int b = 0; b < 12; b++)
    for (int i = 0; i < 16; i++)
    map(0, 8, 64'h10_0000 + 64'h1000 * b + i, 64'h1_0000 + 64 * b + i, 0, 1, 1);
    for (int i = 0; i < 128; i++) map(1, 4, 64'h20_0000 + i, 64'h2_0000 + i, 0, 1, 1);
    for (int b = 0; b < 12; b++)
    for (int i = 0; i < 16; i++) translate(66, 0, 8, 64'h10_0000 + 64'h1000 * b + i, 0);
    repeat (4 * RTT) @(negedge clk);
    prefetch_hits.delete();
    for (int i = 0; i < 128; i++) translate(67, 1, 4, 64'h20_0000 + i, 0);
    $display("[%0d] dead lines done, %0d of 16 lines of the stream were prefetched", cycle,
             count_of(prefetch_hits, 1));
    if (count_of(prefetch_hits, 1) < 12)
      fail("the stream after the dead lines was not prefetched");

    // many lookups at once across functions
    for (int i = 0; i < 120; i++) begin
      automatic int f = i % 2;
      lookup(i, f, f ? 2 : 1, f ? 64'h300 + (i % 3) : 64'h100 + (i % 64), 0);
    end
    drain();
    $display("[%0d] burst done", cycle);

    // change a mapping, invalidate, and see the new one
    map(0, 1, 64'h105, 64'hABCD, 0, 1, 1);
    invalidate(INV_RANGE, 0, 1, 64'h105, 0);
    translate(5, 0, 1, 64'h105, 0);
    map(0, 1, 64'h106, 64'hABCE, 0, 1, 1);
    invalidate(INV_PASID, 0, 1, 0, 0);
    translate(6, 0, 1, 64'h106, 0);
    translate(7, 0, 1, 64'h107, 0);
    // a function invalidation must drop the function's leaf lines too
    translate(8, 0, 1, 64'h108, 0);
    map(0, 1, 64'h108, 64'hABCF, 0, 1, 1);
    invalidate(INV_FUNC, 0, 0, 0, 0);
    translate(8, 0, 1, 64'h108, 0);
    // invalidation while walks are in flight
    for (int k = 0; k < 40; k++) begin
      map(0, 1, 64'h200 + k, 64'hA000 + k, 0, 1, 1);
      unchecked[10] = 1;
      lookup(10, 0, 1, 64'h200 + k, 0);
      repeat ($urandom_range(5 * RTT, 0)) @(negedge clk);
      map(0, 1, 64'h200 + k, 64'hB000 + k, 0, 1, 1);
      invalidate(INV_RANGE, 0, 1, 64'h200 + k, 0);
      drain();
      translate(11, 0, 1, 64'h200 + k, 0);
    end
    $display("[%0d] invalidation done", cycle);

    // a table read error
    bad_line[pasid_table[2]+0] = 1;
    map(2, 3, 64'h500, 64'h600, 0, 1, 1);
    translate(12, 2, 3, 64'h500, 0);

    // Bus master enable clears while the PASID-table read of a walk is out.
    // The walk faults when it needs its level-4 read, and no read of the
    // function follows when the enable is set again.
    begin
      longint reads_then;
      longint waited;
      map(2, 9, 64'h700, 64'h800, 0, 1, 1);
      hold_cpl[2] = 1;
      reads_then = reads_func.exists(2) ? reads_func[2] : 0;
      expect_fault[17] = FLT_BME;
      lookup(17, 2, 9, 64'h700, 0);
      waited = 0;
      while ((reads_func.exists(
          2
      ) ? reads_func[2] : 0) == reads_then && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= 2000) fail("the walk sent no PASID-table read");
      func_state.bme[2] = 0;
      repeat (20) @(negedge clk);
      reads_then = reads_func[2];
      hold_cpl.delete(2);
      waited = 0;
      while (live.exists(
          17
      ) && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (live.exists(17)) fail("no answer for the walk that met bus master enable clear");
      repeat (100) @(negedge clk);
      func_state.bme[2] = 1;
      repeat (200) @(negedge clk);
      if (reads_func[2] != reads_then)
        fail($sformatf("%0d table reads after bus master enable cleared", reads_func[2] - reads_then
             ));
      translate(18, 2, 9, 64'h700, 0);
    end
    $display("[%0d] bus master enable done", cycle);

    // function reset in flight
    lookup(13, 1, 2, 64'h300, 0);
    lookup(14, 0, 1, 64'h120, 0);
    @(negedge clk);
    func_state.quiesce[1] = 1;
    live.delete(13);
    while (!(ack_tlb[1] && ack_ctx[1] && ack_walk[1])) @(negedge clk);
    @(negedge clk);
    func_state.quiesce[1] = 0;
    drain();
    reg_write(1, REG_PASID_BASE_LO, 32'(pasid_table[1]));
    reg_write(1, REG_PASID_BASE_HI, 32'(pasid_table[1] >> 32));
    reg_write(1, REG_PASID_SIZE, 8);
    translate(15, 1, 2, 64'h300, 1);

    // a function reset must drop the function's leaf lines
    translate(16, 1, 2, 64'h301, 0);
    map(1, 2, 64'h301, 64'hAB01, 0, 1, 1);
    func_state.quiesce[1] = 1;
    while (!(ack_tlb[1] && ack_ctx[1] && ack_walk[1])) @(negedge clk);
    @(negedge clk);
    func_state.quiesce[1] = 0;
    reg_write(1, REG_PASID_BASE_LO, 32'(pasid_table[1]));
    reg_write(1, REG_PASID_BASE_HI, 32'(pasid_table[1] >> 32));
    reg_write(1, REG_PASID_SIZE, 8);
    translate(16, 1, 2, 64'h301, 0);
    $display("[%0d] reset done", cycle);

    // Eight functions whose walks need a tag they cannot take must not hold
    // up another function's walk, and their walks go on once they can.
    begin
      localparam int FIRST = 3;
      localparam int HELD = WALKS;
      longint waited;
      longint start;
      bit sent;
      for (int f = FIRST; f < FIRST + HELD; f++) begin
        reg_write(f, REG_PASID_BASE_LO, 32'(pasid_table[f]));
        reg_write(f, REG_PASID_BASE_HI, 32'(pasid_table[f] >> 32));
        reg_write(f, REG_PASID_SIZE, 8);
        map(f, 1, 64'hA00 + f, 64'hB00 + f, 0, 1, 1);
        hold_cpl[f] = 1;
        lookup(20 + f, f, 1, 64'hA00 + f, 0);
      end
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
        sent = 1;
        for (int f = FIRST; f < FIRST + HELD; f++) if (!reads_func.exists(f)) sent = 0;
      end while (!sent && waited < 4000);
      if (!sent) fail("the held functions' walks sent no table read");
      for (int f = FIRST; f < FIRST + HELD; f++) force_full[f] = 1;
      for (int f = FIRST; f < FIRST + HELD; f++) hold_cpl.delete(f);
      repeat (200) @(negedge clk);
      for (int f = FIRST; f < FIRST + HELD; f++)
      if (!live.exists(20 + f)) fail($sformatf("walk of held function %0d answered", f));

      map(0, 1, 64'h3300, 64'h4400, 0, 1, 1);
      start = cycle;
      translate(19, 0, 1, 64'h3300, 0);
      $display("[%0d] walk beside %0d held functions answered in %0d cycles", cycle, HELD,
               cycle - start);
      if (cycle - start > 20 * (RTT + RTT_JITTER))
        fail($sformatf("walk beside held functions took %0d cycles", cycle - start));

      for (int f = FIRST; f < FIRST + HELD; f++) force_full[f] = 0;
      drain();
    end
    $display("[%0d] held functions done", cycle);

    // random traffic, remaps with invalidations, resets
    for (int f = 0; f < 3; f++) begin
      for (int p = 1; p <= 2; p++) begin
        for (int i = 0; i < 96; i++) begin
          automatic longint vpn = 64'h6000 + (p << 12) + i;
          if (i < 32) map(f, p, vpn, 64'h20000 + f * 4096 + p * 512 + i, 0, 1, i % 7 != 3);
          else if (i < 64) begin
            if (i % 16 == 0) map(f, p, vpn, 64'h30000 + f * 4096 + p * 512 + i, 1, 1, 1);
          end
        end
        map(f, p, 64'h200000 + (p << 10), 64'h40000 + f * 512, 2, 1, 1);
      end
    end
    for (int step = 0; step < RANDOM_STEPS; step++) begin
      automatic int choice = $urandom_range(99, 0);
      automatic int f = $urandom_range(2, 0);
      automatic int p = $urandom_range(2, 1);
      if (step % 250 == 0) $display("[%0d] step %0d live %0d", cycle, step, live.size());
      if (choice < 80) begin
        automatic int d = $urandom_range(199, 100);
        automatic
        longint
        vpn = ($urandom_range(
            3, 0
        ) == 0) ? 64'h200000 + (p << 10) + $urandom_range(
            511, 0
        ) : 64'h6000 + (p << 12) + $urandom_range(
            99, 0
        );
        if (!live.exists(d) && !func_state.quiesce[f]) begin
          // an answer to a lookup made before the last invalidation of its function may be old
          if (inv_cycle.exists(f) && inv_cycle[f] + 2 >= cycle) unchecked[d] = 1;
          else unchecked.delete(d);
          lookup(d, f, p, vpn, $urandom_range(1, 0));
        end
      end else if (choice < 92) begin
        automatic int i = $urandom_range(31, 0);
        automatic longint vpn = 64'h6000 + (p << 12) + i;
        map(f, p, vpn, 64'h50000 + $urandom_range(65535, 0), 0, 1, $urandom_range(1, 0));
        foreach (live[d]) if (live[d].f == f) unchecked[d] = 1;
        invalidate(INV_RANGE, f, p, vpn, $urandom_range(2, 0));
        inv_cycle[f] = cycle;
      end else if (choice < 94) begin
        // a new level 1 table for the 4 KB region, through its level 2 pointer
        automatic longint base = 64'h6000 + (p << 12);
        automatic longint t = root_of(f, p);
        automatic longint fresh = alloc_page();
        for (int level = 4; level >= 3; level--)
        t = read_word(t + 8 * ((base >> (9 * (level - 1))) & 511)) & 64'h000F_FFFF_FFFF_F000;
        for (int i = 0; i < 32; i++)
        mem[fresh+8*i] = ((64'h60000 + $urandom_range(65535, 0)) << 12) | 64'hF;
        mem[t+8*((base>>9)&511)] = fresh | 64'h1;
        foreach (live[d]) if (live[d].f == f) unchecked[d] = 1;
        invalidate(INV_RANGE, f, p, base, 9);
        inv_cycle[f] = cycle;
      end else if (choice < 97) begin
        foreach (live[d]) if (live[d].f == f) unchecked[d] = 1;
        invalidate(choice < 96 ? INV_PASID : INV_FUNC, f, p, 0, 0);
        inv_cycle[f] = cycle;
      end else if (choice == 99) begin
        foreach (live[d])
        if (live[d].f == f) begin
          live.delete(d);
          retry.delete(d);
        end
        func_state.quiesce[f] = 1;
        $display("[%0d] reset of %0d", cycle, f);
        while (!(ack_tlb[f] && ack_ctx[f] && ack_walk[f])) begin
          @(negedge clk);
          foreach (live[d])
          if (live[d].f == f) begin
            live.delete(d);
            retry.delete(d);
          end
          if (cycle % 1000 == 0)
            $display(
                "[%0d] waiting ack %b%b%b slots %p reader %p ask %b",
                cycle,
                ack_tlb[f],
                ack_ctx[f],
                ack_walk[f],
                u_walker.u_slots.state_q,
                u_walker.u_reader.state_q,
                itag.req_valid
            );
        end
        @(negedge clk);
        func_state.quiesce[f] = 0;
        reg_write(f, REG_PASID_BASE_LO, 32'(pasid_table[f]));
        reg_write(f, REG_PASID_BASE_HI, 32'(pasid_table[f] >> 32));
        reg_write(f, REG_PASID_SIZE, 8);
      end
      foreach (retry[d]) begin
        automatic req_t r = live[d];
        retry.delete(d);
        if (live.exists(d) && !func_state.quiesce[r.f]) lookup(d, r.f, r.pasid, r.vpn, r.write);
        break;
      end
    end
    drain();
    $display("[%0d] random done, answered %0d reads %0d", cycle, answered, reads);

    repeat (20) @(negedge clk);
    if (u_tlb.u_tlb_chk.failures != 0) fail("TLB checker");
    if (u_walker.u_walker_chk.failures != 0) fail("walker checker");
    if (u_ctx.u_ctx_cache_chk.failures != 0) fail("context checker");
    if (errors == 0) $display("EBL_TEST_PASS");
    $finish;
  end

  // ==========================================================================
  // Tag requests at the prefetch cap
  // ==========================================================================

  // This process is declared after every other process that draws random
  // numbers, because each static process takes its seed in declaration
  // order and the runs of the other cases must stay as they were.
  always @(posedge clk)
    if (rst_n && PREFETCH_CAP_CASE) begin
      automatic int f = int'(itag.req_func);
      automatic longint address = longint'(itag.req_addr);

      // request gone without its grant
      if (asked_q && !(itag.req_valid && f == asked_func_q
          && itag.req_prefetch == asked_prefetch_q && address == asked_addr_q)) begin
        withdrawals++;
        if (asked_prefetch_q) begin
          if (!itag.func_pf_full[asked_func_q])
            fail($sformatf("prefetch tag request of line %h withdrawn below the prefetch cap",
                           asked_addr_q));
          withdrawn[asked_addr_q] = 1;
        end else if (!itag.func_full[asked_func_q] && !func_state.quiesce[asked_func_q]
                     && func_state.bme[asked_func_q]) begin
          fail($sformatf("demand tag request of line %h withdrawn below the tag cap",
                         asked_addr_q));
        end
      end

      // prefetch requests and grants
      if (itag.req_valid && itag.req_prefetch && itag.func_pf_full[f])
        fail($sformatf("prefetch tag asked for line %h at the prefetch cap", address));
      if (itag.gnt && itag.req_prefetch) begin
        if (itag.func_pf_full[f])
          fail($sformatf("prefetch tag granted for line %h at the prefetch cap", address));
        if (withdrawn.exists(address)) asked_again[address] = 1;
        prefetch_grants[f] = prefetch_grants.exists(f) ? prefetch_grants[f] + 1 : 1;
      end

      asked_q          = itag.req_valid && !itag.gnt;
      asked_prefetch_q = itag.req_prefetch;
      asked_func_q     = f;
      asked_addr_q     = address;
    end
