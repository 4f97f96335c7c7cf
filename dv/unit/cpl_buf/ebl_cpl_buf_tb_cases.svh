// ============================================================================
// ebl_cpl_buf_tb_cases.svh : sequence helpers and test phases
// ============================================================================

  // ==========================================================================
  // Test sequence helpers
  // ==========================================================================

  task automatic wait_quiet(int limit);
    int waited = 0;
    while ((pool.size() != 0 || cur_busy || beat_valid || retire_q.size() != 0 ||
            rdctx.retire_valid) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    // the buffer holds several cycles of work behind the link
    for (int i = 0; i < 200; i++) begin
      bit busy = 0;
      for (int id = 0; id < 256; id++) if (id_queue[id].size() != 0) busy = 1;
      if (!busy) break;
      repeat (20) @(posedge clk);
    end
    repeat (40) @(posedge clk);
  endtask

  task automatic check_drained(string phase);
    for (int id = 0; id < 256; id++) begin
      if (id_queue[id].size() != 0) begin
        fail($sformatf("%s: ID %0d still has %0d reads", phase, id, id_queue[id].size()));
        id_queue[id].delete();
      end
    end
    for (int l = 0; l < SEGS; l++) begin
      if (expect_code[l].size() != 0) begin
        fail($sformatf("%s: lane %0d missed %0d events", phase, l, expect_code[l].size()));
        expect_code[l].delete();
        expect_func[l].delete();
        expect_hdr[l].delete();
      end
    end
    if (expect_timeout_func.size() != 0) begin
      fail($sformatf("%s: %0d timeout events missed", phase, expect_timeout_func.size()));
      expect_timeout_func.delete();
      expect_timeout_tag.delete();
    end
    foreach (itag_issued[i]) begin
      int t = itag_issued[i];
      if (t_icpl_status[t] >= 0 && !t_drop[t] && !t_icpl_expect[t]) begin
        fail($sformatf("%s: internal tag %0d never answered", phase, t));
      end
      if (t_icpl_status[t] < 0 && t_icpl_expect[t]) begin
        fail($sformatf("%s: dropped internal tag %0d answered", phase, t));
      end
      if (t_live[t]) fail($sformatf("%s: internal tag %0d never released", phase, t));
    end
    itag_issued.delete();
    $display("phase %s done at cycle %0d: %0d bursts, %0d beats, %0d events, %0d answers", phase,
             cycle, bursts_done, beats_seen, events_seen, icpl_seen);
  endtask

  // one read whose chunks all complete, with completions added to the pool
  task automatic read_now(int id, int f, longint addr, int len, int mrrs, int max_cpl_blocks,
                          int first_bank = -1);
    int slot;
    cpl_t completions[$];
    do begin
      issue_read(id, f, addr, len, mrrs, max_cpl_blocks, first_bank, slot, completions);
      if (slot < 0) @(posedge clk);
    end while (slot < 0);
    foreach (completions[i]) pool.push_back(completions[i]);
  endtask

  function automatic longint rand_addr(int len);
    longint page = longint'($urandom_range(0, 1 << 20)) << 12;
    int     max_beat = 31 - len;
    longint offset = longint'($urandom_range(0, max_beat)) << 7;
    return page + offset + $urandom_range(0, 127);
  endfunction

  // ==========================================================================
  // Phases
  // ==========================================================================

  // two completions of one tag in one beat and in consecutive beats
  task automatic phase_same_tag();
    int slot;
    cpl_t completions[$];
    ordered_link = 1;
    idle_percent     = 0;
    for (int pattern = 0; pattern < 3; pattern++) begin
      link_hold = 1;
      completions.delete();
      issue_read(pattern, 0, 64'h10000 + pattern * 4096, 3, 512, 1, -1, slot, completions);
      // 0: pairs in one beat, 1: lane 1 then lane 0, 2: lane 0 then lane 0
      foreach (completions[i]) begin
        if (pattern == 1 && i == 0) completions[i].gap = 1;
        if (pattern == 2 && i > 0) completions[i].gap = 1;
        pool.push_back(completions[i]);
      end
      link_hold = 0;
      wait_quiet(2000);
    end
    ordered_link = 0;
    idle_percent     = 10;
    check_drained("same tag");
  endtask

  // every burst length and start, random order split at the RCB
  task automatic phase_random(int reads, int ready_percent, string name);
    rready_percent = ready_percent;
    for (int n = 0; n < reads; n++) begin
      int len = $urandom_range(0, 31);
      int mrrs = 128 << $urandom_range(0, 2);
      read_now($urandom_range(0, 255), $urandom_range(0, NF - 1), rand_addr(len), len, mrrs,
               $urandom_range(1, 8));
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 20)) @(posedge clk);
    end
    wait_quiet(50000);
    rready_percent = 100;
    check_drained(name);
  endtask

  // in-order R per ID with later reads of an ID completing first
  task automatic phase_id_order();
    int slot;
    cpl_t mine[$];
    cpl_t completions[$];
    link_hold = 1;
    for (int r = 0; r < 12; r++) begin
      completions.delete();
      issue_read(r % 3, 1, rand_addr(3), 3, 256, 2, -1, slot, completions);
      foreach (completions[i]) mine.push_back(completions[i]);
    end
    // newest first on the link
    ordered_link = 1;
    for (int i = mine.size() - 1; i >= 0; i--) pool.push_back(mine[i]);
    link_hold = 0;
    wait_quiet(20000);
    ordered_link = 0;
    check_drained("ID order");
  endtask

  // every bad completion kind, each in a read among good ones
  task automatic phase_bad();
    kind_e kinds[] = '{
        K_UNEXP_TAG,
        K_WRONG_RID,
        K_BAD_BC,
        K_BAD_LA,
        K_BAD_LEN,
        K_OVERLAP,
        K_POISON,
        K_UR,
        K_CA,
        K_MALFORMED
    };
    foreach (kinds[k]) begin
      int slot;
      cpl_t completions[$];
      cpl_t bad;
      link_hold = 1;
      read_now(10, 2, rand_addr(7), 7, 512, 2);
      completions.delete();
      issue_read(11, 3, 64'h2000_0000 + k * 8192, 7, 512, 2, -1, slot, completions);
      read_now(12, 1, rand_addr(7), 7, 512, 2);
      bad = completions[0];
      unique case (kinds[k])
        K_UNEXP_TAG: begin
          bad.kind = K_UNEXP_TAG;
          bad.tag = (free_tags.size() > 0) ? free_tags[0] : CTX_DEPTH + 3;
          bad.rid_func = 1;
          pool.push_back(bad);
          foreach (completions[i]) pool.push_back(completions[i]);
        end
        K_WRONG_RID: begin
          bad.kind     = K_WRONG_RID;
          bad.rid_func = (k % 2 == 0) ? 1 : NF + 1;
          pool.push_back(bad);
          foreach (completions[i]) pool.push_back(completions[i]);
        end
        K_OVERLAP: begin
          // the duplicate follows the original, the rest arrive afterwards
          ordered_link = 1;
          pool.push_back(completions[0]);
          pool.push_back(completions[0]);
          for (int i = 1; i < completions.size(); i++) pool.push_back(completions[i]);
        end
        K_MALFORMED: begin
          // a multi-piece completion whose last piece is marked
          foreach (completions[i]) pool.push_back(completions[i]);
          completions.delete();
          issue_read(13, 3, 64'h3000_0000 + 96, 7, 512, 8, -1, slot, completions);
          completions[0].len_dw     = (512 - 96) / 4;
          completions[0].bytes_left = t_bytes[completions[0].tag];
          completions[0].kind       = K_MALFORMED;
          pool.push_back(completions[0]);
          for (int i = 1; i < completions.size(); i++) if (completions[i].tag != completions[0].tag) pool.push_back(completions[i]);
        end
        default: begin
          bad.kind = kinds[k];
          pool.push_back(bad);
          for (int i = 1; i < completions.size(); i++) pool.push_back(completions[i]);
        end
      endcase
      link_hold = 0;
      wait_quiet(20000);
      ordered_link = 0;
    end
    // faults on the completion that ends the chunk, and a payload past its length
    for (int k = 0; k < 4; k++) begin
      int slot;
      int last_of_first;
      cpl_t completions[$];
      link_hold = 1;
      issue_read(16, 2, 64'h4100_0000 + k * 8192, 7, 512, 2, -1, slot, completions);
      last_of_first = 0;
      foreach (completions[i]) if (completions[i].tag == completions[0].tag) last_of_first = i;
      ordered_link = 1;
      if (k < 3) begin
        completions[last_of_first].kind = (k == 0) ? K_BAD_LA : (k == 1) ? K_BAD_BC : K_BAD_LEN;
        foreach (completions[i]) pool.push_back(completions[i]);
      end else begin
        // the rest of the chunk first, then one block with two pieces too many
        for (int i = 1; i < completions.size(); i++) pool.push_back(completions[i]);
        completions[0].kind = K_LONG;
        pool.push_back(completions[0]);
      end
      link_hold = 0;
      wait_quiet(20000);
      ordered_link = 0;
    end
    // single-completion poisoned and malformed reads
    begin
      int slot;
      cpl_t completions[$];
      link_hold = 1;
      issue_read(14, 0, 64'h4000_0000, 0, 512, 8, -1, slot, completions);
      completions[0].kind = K_POISON;
      pool.push_back(completions[0]);
      completions.delete();
      issue_read(15, 0, 64'h4000_1000, 0, 512, 8, -1, slot, completions);
      completions[0].kind = K_MALFORMED;
      pool.push_back(completions[0]);
      link_hold = 0;
      wait_quiet(20000);
    end
    check_drained("bad completions");
  endtask

  // a completion's write still queued behind others when its read is ready
  task automatic phase_drain_race();
    cpl_t first_half [$];
    cpl_t second_half[$];
    for (int round = 0; round < 4; round++) begin
      // one-block reads, all in bank 3, on their own IDs
      link_hold  = 1;
      rready_percent = 0;
      first_half.delete();
      second_half.delete();
      for (int n = 0; n < 40; n++) begin
        int slot;
        cpl_t completions[$];
        do begin
          issue_read(100 + n, 1, 64'h6000_0000 + round * 65536 + n * 256 + 64, 0, 128, 1, 3, slot,
                     completions);
          if (slot < 0) @(posedge clk);
        end while (slot < 0);
        // some of the later ones time out just after their data arrives
        if (n >= 20 && n % 5 == round % 5) completions[0].retire_after = 1;
        foreach (completions[i]) begin
          if (n < 20) first_half.push_back(completions[i]);
          else second_half.push_back(completions[i]);
        end
      end
      // Odd rounds: the first half waits in the R queue, then the drain
      // streams it while the rest arrives. Even rounds: all arrive at two a
      // beat into an idle drain, so the bank 3 queues back up behind reads
      // that are already complete.
      ordered_link = 1;
      idle_percent     = 0;
      if (round % 2 == 1) begin
        foreach (first_half[i]) pool.push_back(first_half[i]);
        link_hold = 0;
        repeat (150) @(posedge clk);
        link_hold = 1;
        foreach (second_half[i]) pool.push_back(second_half[i]);
      end else begin
        foreach (first_half[i]) pool.push_back(first_half[i]);
        foreach (second_half[i]) pool.push_back(second_half[i]);
      end
      rready_percent = 100;
      link_hold  = 0;
      wait_quiet(50000);
      ordered_link = 0;
      idle_percent     = 10;
    end
    // Bank 3 queues full of writes of reads that cannot drain yet, then
    // one-block reads in bank 3 whose last data lands behind them while the
    // drain is idle.
    for (int round = 0; round < 4; round++) begin
      cpl_t held[$];
      cpl_t now [$];
      link_hold = 1;
      for (int n = 0; n < 24; n++) begin
        int slot;
        cpl_t completions[$];
        if (n % 3 == 2) begin
          issue_read(140 + n, 1, 64'h6800_0000 + round * 65536 + n * 256 + 64, 0, 128, 1, 3, slot,
                     completions);
          if (round % 2 == 1 && n % 6 == 5) completions[0].retire_after = 1;
          foreach (completions[i]) now.push_back(completions[i]);
        end else begin
          issue_read(140 + n, 1, 64'h6900_0000 + round * 65536 + n * 256, 1, 128, 2, 3, slot, completions);
          foreach (completions[i]) begin
            if (completions[i].tag == completions[0].tag) now.push_back(completions[i]);
            else held.push_back(completions[i]);
          end
        end
      end
      ordered_link = 1;
      idle_percent     = 0;
      rready_percent   = 100;
      foreach (now[i]) pool.push_back(now[i]);
      link_hold = 0;
      repeat (300) @(posedge clk);
      foreach (held[i]) pool.push_back(held[i]);
      wait_quiet(50000);
      ordered_link = 0;
      idle_percent     = 10;
    end
    check_drained("drain before write");
  endtask

  // retirement with part of the chunk in, and between pieces of a completion
  task automatic phase_retire();
    int slot;
    cpl_t completions[$];
    // timeout after the first completion of a chunk, the rest arrives late
    link_hold = 1;
    issue_read(30, 2, 64'h7000_0000, 15, 512, 2, -1, slot, completions);
    ordered_link = 1;
    completions[0].retire_after = 1;
    foreach (completions[i]) pool.push_back(completions[i]);
    link_hold = 0;
    wait_quiet(20000);
    // retire while a four-piece completion is on the link
    completions.delete();
    link_hold = 1;
    issue_read(31, 2, 64'h7100_0000, 3, 512, 8, -1, slot, completions);
    completions[0].len_dw     = 128;
    completions[0].bytes_left = 512;
    pool.push_back(completions[0]);
    link_hold = 0;
    wait (cur_busy && cur_piece == 2);
    retire_q.push_back(completions[0].tag);
    retire_why.push_back(RET_TIMEOUT);
    wait_quiet(20000);
    // a complete tag retired while an older read of its ID holds it back
    begin
      cpl_t older[$];
      link_hold = 1;
      issue_read(32, 1, 64'h7200_0000, 1, 128, 2, -1, slot, older);
      completions.delete();
      issue_read(32, 1, 64'h7200_4000, 1, 128, 2, -1, slot, completions);
      foreach (completions[i]) pool.push_back(completions[i]);
      link_hold = 0;
      repeat (100) @(posedge clk);
      retire_q.push_back(completions[0].tag);
      retire_why.push_back(RET_TIMEOUT);
      repeat (20) @(posedge clk);
      foreach (older[i]) pool.push_back(older[i]);
      wait_quiet(20000);
    end
    // both reads of a burst time out, the second has all of its data
    begin
      bit seen[int];
      int dropped;
      link_hold = 1;
      completions.delete();
      issue_read(33, 2, 64'h7300_0000, 7, 512, 8, -1, slot, completions);
      dropped = completions[0].tag;
      foreach (completions[i]) if (completions[i].tag != dropped) pool.push_back(completions[i]);
      link_hold = 0;
      repeat (100) @(posedge clk);
      foreach (completions[i]) begin
        if (!seen.exists(completions[i].tag)) begin
          seen[completions[i].tag] = 1;
          retire_q.push_back(completions[i].tag);
          retire_why.push_back(RET_TIMEOUT);
        end
      end
      wait_quiet(20000);
    end
    ordered_link = 0;
    check_drained("retire");
  endtask

  // ==========================================================================
  // Drain bound
  // ==========================================================================

  function automatic int blocks_free();
    int n = 0;
    for (int b = 0; b < BANKS; b++) n += free_rows[b].size();
    return n;
  endfunction

  // The buffer is filled with complete bursts while R is held, the late
  // burst sits behind ready bursts of its own ID, and its chunks time out.
  // From the last retire, its last beat must leave within the bound.
  task automatic phase_drain_bound(int ahead_same_id);
    localparam int LATE_ID = 210;
    int     slot;
    int     late_slot;
    int     late_tags[$];
    int     last_tag;
    int     fill_id;
    int     fillers;
    int     lasts;
    longint t_retired;
    longint t_done;
    cpl_t   completions[$];
    cpl_t   late[$];

    rready_percent = 0;
    link_hold  = 1;
    for (int k = 0; k < ahead_same_id; k++) begin
      read_now(LATE_ID, 1, 64'hB000_0000 + 64'(k) * 64'h1000, 31, 512, 8, 0);
    end
    do begin
      issue_read(LATE_ID, 2, 64'hB100_0000, 31, 512, 8, 0, late_slot, late);
      if (late_slot < 0) @(posedge clk);
    end while (late_slot < 0);
    foreach (late[i]) begin
      bit seen = 0;
      foreach (late_tags[j]) if (late_tags[j] == late[i].tag) seen = 1;
      if (!seen) late_tags.push_back(late[i].tag);
    end

    // fill every block left with 4 KB bursts, then single blocks
    fill_id = 0;
    fillers = 0;
    forever begin
      if (fill_id == LATE_ID) fill_id++;
      completions.delete();
      issue_read(fill_id % 256, 3, 64'hC000_0000 + 64'(fillers) * 64'h1000, 31, 512, 8, 0, slot, completions);
      if (slot < 0) break;
      foreach (completions[i]) pool.push_back(completions[i]);
      fill_id++;
      fillers++;
    end
    // the blocks of the beats already in the R queue are refilled once
    for (int pass = 0; pass < 2; pass++) begin
      for (int b = 0; b < BANKS; b++) begin
        forever begin
          if (fill_id == LATE_ID) fill_id++;
          completions.delete();
          issue_read(fill_id % 256, 3, 64'hC000_0040 + 64'(fillers) * 64'h1000, 0, 512, 8, b,
                     slot, completions);
          if (slot < 0) break;
          foreach (completions[i]) pool.push_back(completions[i]);
          fill_id++;
          fillers++;
        end
      end
      link_hold = 0;
      while (pool.size() != 0 || cur_busy || beat_valid) @(posedge clk);
      repeat (100) @(posedge clk);
    end
    if (blocks_free() != 0) begin
      fail($sformatf("drain bound: %0d blocks left free", blocks_free()));
    end

    // time out the late burst, then accept R every cycle
    last_tag = late_tags[late_tags.size()-1];
    foreach (late_tags[i]) begin
      retire_q.push_back(late_tags[i]);
      retire_why.push_back(RET_TIMEOUT);
    end
    t_retired = -1;
    while (t_retired < 0) begin
      @(posedge clk);
      if (rdctx.retire_valid && int'(rdctx.retire_tag) == last_tag) t_retired = cycle;
    end
    rready_percent = 100;
    lasts = 0;
    t_done = -1;
    while (t_done < 0 && cycle - t_retired < 4 * DRAIN_BOUND) begin
      @(posedge clk);
      if (axi.rvalid && axi.rready && axi.rlast && int'(axi.rid) == LATE_ID) begin
        lasts++;
        if (lasts == ahead_same_id + 1) t_done = cycle;
      end
    end
    if (t_done < 0) begin
      fail("drain bound: late burst never answered");
    end else if (t_done - t_retired > DRAIN_BOUND) begin
      fail($sformatf("drain bound: last beat %0d cycles after the retire, bound %0d",
                     t_done - t_retired, DRAIN_BOUND));
    end
    $display("drain bound: %0d bursts ahead, last beat %0d cycles after the retire, bound %0d",
             fillers + ahead_same_id, t_done - t_retired, DRAIN_BOUND);
    wait_quiet(20000);
    check_drained("drain bound");
  endtask

  // slots answered whole and internal reads
  task automatic phase_internal();
    int   tag;
    int   tags[$];
    cpl_t completions  [$];
    issue_error_slot(40, 1, 64'h8000_0000, 4);
    read_now(40, 1, rand_addr(2), 2, 256, 2);
    issue_error_slot(40, 1, 64'h8000_1000, 0);
    for (int n = 0; n < 24; n++) begin
      completions.delete();
      issue_internal($urandom_range(0, NF - 1), n % 2, (64'h9000_0000 + n * 64), tag, completions);
      if (tag < 0) continue;
      tags.push_back(tag);
      unique case (n % 6)
        1: completions[0].kind = K_UR;
        2: completions[0].kind = K_CA;
        3: completions[0].kind = K_POISON;
        4: begin
          retire_q.push_back(tag);
          retire_why.push_back((n % 4 == 0) ? RET_CANCEL : RET_TIMEOUT);
          continue;
        end
        5: begin
          // dropped, then completed, timed out or answered badly
          retire_q.push_back(tag);
          retire_why.push_back(RET_STALE);
          repeat (12) @(posedge clk);
          if ((n / 6) % 3 == 2) begin
            completions[0].kind = K_BAD_LA;
          end else if ((n / 6) % 3 == 1) begin
            retire_q.push_back(tag);
            retire_why.push_back(RET_TIMEOUT);
            continue;
          end
        end
        default: begin
        end
      endcase
      pool.push_back(completions[0]);
    end
    wait_quiet(20000);
    check_drained("internal");
  endtask

  // A copy of a finished internal read's completion meets a new allocation
  // of its tag. The copy's context is read in the cycle before the new
  // context write, long before the new read could have been sent, so the
  // copy is unexpected and the new owner is answered by its own completion.
  task automatic phase_dup_realloc();
    ordered_link = 1;
    idle_percent = 0;
    for (int round = 0; round < 4; round++) begin
      int   tag;
      int   again;
      int   f;
      cpl_t first[$];
      cpl_t second[$];
      cpl_t copy;

      // first owner, the invalidation unit
      f = (1 + round) % NF;
      first.delete();
      issue_internal(f, ITAG_INVAL, 64'hA000_0000 + round * 64, tag, first);
      if (tag < 0) begin
        fail("duplicate after reallocation: no internal tag");
        return;
      end
      pool.push_back(first[0]);
      wait_quiet(2000);
      if (t_live[tag]) begin
        fail($sformatf("duplicate after reallocation: tag %0d not released", tag));
        return;
      end

      // the same tag is taken next
      foreach (free_itags[i]) begin
        if (free_itags[i] == tag) begin
          free_itags.delete(i);
          break;
        end
      end
      free_itags.push_front(tag);

      // The copy is driven, and the tag is given to the walker from the
      // cycle after the copy is taken.
      copy = first[0];
      pool.push_back(copy);
      wait (cpl.valid[0] === 1'b1);
      @(posedge clk);
      #1;
      second.delete();
      issue_internal(f, ITAG_WALK, 64'hB000_0000 + round * 64, again, second);
      if (again != tag) fail($sformatf("duplicate after reallocation: took %0d, not %0d", again, tag));
      repeat (10 + round) @(posedge clk);
      pool.push_back(second[0]);
      wait_quiet(2000);
    end
    ordered_link = 0;
    idle_percent = 10;
    check_drained("duplicate after reallocation");
  endtask

  // function reset: retire the function's tags, ack once it has nothing left
  task automatic phase_flr();
    int f = 3;
    rready_percent = 50;
    link_hold  = 1;
    for (int n = 0; n < 6; n++) read_now(50 + n, f, rand_addr(5), 5, 256, 2);
    read_now(60, 0, rand_addr(5), 5, 256, 2);
    // deliver only a part of the function's completions
    begin
      cpl_t keep[$];
      foreach (pool[i])
      if (t_func[pool[i].tag] != f || $urandom_range(0, 1) == 0) keep.push_back(pool[i]);
      pool = keep;
    end
    link_hold = 0;
    repeat (100) @(posedge clk);
    func.quiesce[f] <= 1'b1;
    link_hold = 1;
    @(posedge clk);
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (t_live[t] && t_func[t] == f && t_state[t] == T_ACTIVE) begin
        retire_q.push_back(t);
        retire_why.push_back(RET_FLR);
      end
    end
    // completions still queued for the function are late
    begin
      cpl_t keep[$];
      foreach (pool[i]) if (t_func[pool[i].tag] != f) keep.push_back(pool[i]);
      pool = keep;
    end
    link_hold = 0;
    for (int waited = 0; waited < 20000 && !flr_ack[f]; waited++) begin
      @(posedge clk);
    end
    if (!flr_ack[f]) fail("no function reset acknowledge");
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (t_live[t] && t_func[t] == f)
        fail($sformatf("acknowledge with tag %0d of the function", t));
    end
    for (int s = 0; s < RD_SLOTS; s++) begin
      if (s_open[s] && s_func[s] == f) fail($sformatf("acknowledge with slot %0d open", s));
    end
    func.quiesce[f] <= 1'b0;
    rready_percent = 100;
    wait_quiet(20000);
    check_drained("function reset");
  endtask
