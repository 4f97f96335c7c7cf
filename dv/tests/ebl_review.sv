// ============================================================================
// ebl_review.sv : cases from the design review, one per run
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int        PASID   = 3;
  localparam addr_t     VA      = 64'h0000_4000_0000_0000;
  localparam bit [31:0] TIMEOUT = 32'h0000_2000;

  string case_name;
  int    func_a;
  int    func_b;
  addr_t phys;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // VA and PA of page p in the area of function f
  function automatic addr_t va_of(int f, int page);
    return VA + addr_t'(f) * 64'h10_0000_0000 + addr_t'(page) * 4096;
  endfunction

  function automatic addr_t pa_of(int f, int page);
    return phys + addr_t'(f == func_a ? 0 : 1) * 64'h80_0000 + addr_t'(page) * 4096;
  endfunction

  function automatic void map_pages(int f, int first, int count);
    for (int p = first; p < first + count; p++)
      tb_top.drv.map_page(f, PASID, va_of(f, p), pa_of(f, p), PAGE_4K);
  endfunction

  function automatic longint seq_of_write(addr_t target);
    for (int i = tx_log.size() - 1; i >= 0; i--)
      if (tx_log[i].is_mwr() && {tx_log[i].addr[63:2], 2'b00} == target) return tx_log[i].seq;
    return -1;
  endfunction

  function automatic int tlp_after(longint seq, addr_t lo, addr_t hi);
    foreach (tx_log[i])
      if (tx_log[i].seq > seq && !tx_log[i].is_cpl() && tx_log[i].addr >= lo &&
          tx_log[i].addr < hi)
        return i;
    return -1;
  endfunction

  function automatic bit [31:0] cmd_index(int f);
    return tb_top.drv.cmd_tail[f];
  endfunction

  // the model and the driver forget what a function reset cleared
  task automatic tables(int f);
    tb_top.drv.setup_pasid_table(f, 16);
    void'(tb_top.drv.add_pasid(f, PASID));
  endtask

  // ==========================================================================
  // R1: cold head read, then 32 hot reads on one ID
  // ==========================================================================

  task automatic test_r1_cold_head();
    ebl_axi_req head;
    ebl_axi_req hot[$];

    // The block quota holds eight 4 KB reads at 512 tags and two at 128, so
    // 33 of them on one ID take several round trips. The timeout is raised to
    // leave room for those, so that only starvation of the head can fail.
    tb_top.drv.reg_write(0, REG_CPL_TIMEOUT, 32'h0001_0000);
    tb_top.drv.sync(0);
    map_pages(func_a, 0, 33);
    map_pages(func_a, 1000, 1);
    for (int p = 1; p <= 32; p++)
      hot.push_back(tb_top.dma.read(p, va_of(func_a, p), 0, func_a, PASID));
    tb_top.dma.wait_idle();
    hot.delete();

    // slow table reads keep the head on its walk while the hot reads reserve
    latency_min = 800;
    latency_max = 1000;
    tb_top.rc.table_delay[func_a] = 2000;
    head = tb_top.dma.read(3, va_of(func_a, 1000), 31, func_a, PASID);
    for (int p = 1; p <= 32; p++)
      hot.push_back(tb_top.dma.read(3, va_of(func_a, p), 31, func_a, PASID));
    tb_top.dma.wait_idle();
    tb_top.rc.table_delay[func_a] = 0;
    if (head.all_slverr()) fail("cold head read answered SLVERR behind hot reads of its ID");
    foreach (hot[i])
      if (hot[i].done_cycle < head.done_cycle)
        fail($sformatf("hot read %0d finished before the head of ID 3", i));
  endtask

  // ==========================================================================
  // R2: INV, INV, WAIT with a stale-translated write held by credits
  // ==========================================================================

  task automatic test_fence_inv_inv_wait();
    ebl_axi_req held;
    ebl_axi_req fillers[$];
    bit [31:0]  data;
    longint     took;
    longint     status_seq;
    longint     held_seq;
    int         inv_second;
    int         index;
    addr_t      old_pa;

    map_pages(func_a, 0, 8);
    tb_top.drv.cmd_ring_setup(func_a, 64);
    tb_top.drv.msix_setup(func_a, 6);
    void'(tb_top.dma.read(0, va_of(func_a, 0), 0, func_a, PASID));
    tb_top.dma.wait_idle();
    old_pa = pa_of(func_a, 0);

    // posted credits run out, the write through page 0 stays queued
    tb_top.ctl.hold_returns[FC_POSTED] = 1;
    for (int i = 0; i < 48; i++)
      fillers.push_back(tb_top.dma.write(16 + i % 16, va_of(func_a, 1 + i / 8) + 512 * (i % 8), 0,
                                         func_a, PASID, -1, i));
    held = tb_top.dma.write(9, va_of(func_a, 0) + 256, 1, func_a, PASID, -1, 77);
    tb_top.idle(2000);
    if (held.done) fail("the held write finished without posted credits");

    // page 0 moves, INV(0) flips the epoch, INV(1) must wait for the held write
    tb_top.drv.map_page(func_a, PASID, va_of(func_a, 0), old_pa + 64'h40_0000, PAGE_4K);
    tb_top.drv.inv_range(func_a, PASID, va_of(func_a, 0), 0);
    inv_second = cmd_index(func_a);
    tb_top.drv.inv_range(func_a, PASID, va_of(func_a, 1), 0);
    tb_top.drv.cmd_wait(func_a, 32'hFE4C_0002, 1, 6);
    tb_top.idle(3000);
    tb_top.drv.reg_read(func_a, REG_CMD_HEAD, data);
    if (data[11:0] != inv_second)
      fail($sformatf("CMD_HEAD %0d with the write held, expected %0d (second INV parked)",
                     data[11:0], inv_second));
    tb_top.drv.reg_read(func_a, REG_CMD_STATUS, data);
    if (!data[8]) fail($sformatf("CMD_STATUS %h does not show the ring parked", data));

    tb_top.ctl.hold_returns[FC_POSTED] = 0;
    tb_top.drv.wait_status_is(func_a, 32'hFE4C_0002, took);
    tb_top.dma.wait_done(held);
    tb_top.idle(500);
    status_seq = seq_of_write(tb_top.drv.wait_status[func_a]);
    held_seq   = seq_of_write(old_pa + 256);
    if (held_seq < 0 || held_seq > status_seq)
      fail($sformatf("WAIT status (TLP %0d) before the held write to the old page (TLP %0d)",
                     status_seq, held_seq));
    index = tlp_after(status_seq, old_pa, old_pa + 4096);
    if (index >= 0) fail($sformatf("stale TLP after WAIT: %s", tx_log[index].sprint()));
  endtask

  // ==========================================================================
  // R3: one function's WAIT beside another's lost completion
  // ==========================================================================

  task automatic test_fence_independent();
    ebl_axi_req lost;
    longint     took;
    map_pages(func_b, 0, 4);
    tb_top.drv.cmd_ring_setup(func_a, 64);
    tb_top.drv.cmd_ring_setup(func_b, 64);
    tb_top.drv.sync(func_b);
    inject_func = func_b;
    inject_next.push_back(INJ_DROP);
    lost = tb_top.dma.read(4, va_of(func_b, 0), 3, func_b, PASID);
    while (inject_next.size() != 0) @(posedge tb_top.clk);
    inject_func = -1;

    // func_b's own WAIT parks behind the lost read, func_a's is served meanwhile
    tb_top.drv.inv_pasid(func_b, PASID);
    tb_top.drv.cmd_wait(func_b, 32'h0000_0B03, 0);
    tb_top.idle(300);
    tb_top.drv.inv_pasid(func_a, PASID);
    tb_top.drv.cmd_wait(func_a, 32'h0000_0A03, 0);
    tb_top.drv.wait_status_is(func_a, 32'h0000_0A03, took, 5000);
    note($sformatf("WAIT beside a lost completion took %0d cycles", took));
    if (lost.done) fail("the lost read was answered before the other function's WAIT");
    tb_top.drv.wait_status_is(func_b, 32'h0000_0B03, took, 2 * timeout_cycles);
    tb_top.dma.wait_done(lost);
  endtask

  // ==========================================================================
  // R5: late completion of a quarantined tag after a VF reset
  // ==========================================================================

  task automatic test_late_cpl_after_flr();
    ebl_axi_req held;
    longint     took;
    map_pages(func_b, 0, 64);
    tb_top.drv.sync(func_b);

    // the last time the link partner may answer
    late_cycles = 2 * timeout_cycles - 200;
    inject_func = func_b;
    inject_next.push_back(INJ_LATE);
    held = tb_top.dma.read(3, va_of(func_b, 50), 3, func_b, PASID);
    while (inject_next.size() != 0) @(posedge tb_top.clk);
    inject_func = -1;
    allow_errors(func_b);
    unexpect_event(func_b, ERR_CPL_TIMEOUT);
    tb_top.idle(200);
    tb_top.drv.forget_function(func_b);
    tb_top.ctl.flr(func_b, took);
    note($sformatf("FLR of function %0d took %0d cycles", func_b, took));
    tb_top.dma.wait_done(held);
    if (held.resp.size() != 0 && held.resp[0] != AXI_SLVERR)
      fail("read retired by the VF reset answered OKAY");

    // new reads of the VF cycle through every tag before the old data arrives
    tables(func_b);
    map_pages(func_b, 0, 64);
    tb_top.drv.sync(func_b);
    for (int i = 0; i < 2 * tb_top.NUM_TAGS; i++)
      void'(tb_top.dma.read(i % 64, va_of(func_b, i % 64) + 512 * ((i / 64) % 8), 3, func_b,
                            PASID));
    tb_top.dma.wait_idle();
    tb_top.idle(int'(2 * timeout_cycles));
  endtask

  // ==========================================================================
  // R6: a walk dropped by FLR, its completions returned late
  // ==========================================================================

  task automatic test_flr_walk_late_cpl();
    ebl_axi_req first;
    longint     took;
    longint     old_reads;
    map_pages(func_b, 0, 1);
    tb_top.drv.sync(func_b);
    allow_event(ERR_CPL_UNEXPECT);
    allow_event(ERR_CPL_TIMEOUT);

    tb_top.rc.table_delay[func_b] = int'(3 * timeout_cycles / 2);
    first = tb_top.dma.read(1, va_of(func_b, 0), 1, func_b, PASID);
    first.may_error = 1;
    for (int i = 0; i < 5000 && tb_top.rc.table_reads_func[func_b] == 0; i++) @(posedge tb_top.clk);
    tb_top.idle(100);
    old_reads = tb_top.rc.table_reads_func[func_b];
    if (old_reads == 0) fail("no table read in flight before the FLR");
    tb_top.drv.forget_function(func_b);
    tb_top.ctl.flr(func_b, took);
    tb_top.rc.table_delay[func_b] = 0;
    tb_top.dma.wait_done(first);

    // the same page now maps elsewhere, and many walks reuse internal tags
    tables(func_b);
    for (int p = 0; p < 48; p++)
      tb_top.drv.map_page(func_b, PASID, va_of(func_b, 512 * p), pa_of(func_b, 100 + p), PAGE_4K);
    tb_top.drv.sync(func_b);
    // Cold walks go in waves of eight, because two walks a function at a
    // time cannot serve 48 scattered misses within one timeout.
    for (int round = 0; round < 3; round++)
      for (int p = 0; p < 48; p++) begin
        void'(tb_top.dma.read(p % 32, va_of(func_b, 512 * p) + 1024 * round, 1, func_b, PASID));
        if (round == 0 && p % 8 == 7) tb_top.dma.wait_idle();
      end
    tb_top.dma.wait_idle();
    tb_top.idle(int'(timeout_cycles));
    if (count_events(func_b, ERR_CPL_UNEXPECT) < old_reads)
      fail($sformatf("%0d late table completions logged as unexpected, %0d were sent late",
                     count_events(func_b, ERR_CPL_UNEXPECT), old_reads));
  endtask

  // ==========================================================================
  // R7: MSI-X after a parked write, with a rejected write behind it
  // ==========================================================================

  task automatic test_msix_after_parked_write();
    ebl_axi_req parked;
    ebl_axi_req rejected;
    map_pages(func_a, 0, 2);
    tb_top.drv.msix_setup(func_a, 4);
    tb_top.drv.sync(func_a);
    tb_top.rc.table_delay[func_a] = 1000;
    parked = tb_top.dma.write(5, va_of(func_a, 1) + 128, 1, func_a, PASID, -1, 5);
    while (!parked.accepted) @(posedge tb_top.clk);
    tb_top.irq.raise(func_a, 4);
    tb_top.irq.wait_sent();
    rejected = tb_top.dma.new_req(1'b1, 6, va_of(func_a, 0), 0, func_a, PASID);
    rejected.burst = 0;
    tb_top.dma.fill_write(rejected, 128, 6);
    tb_top.dma.submit(rejected);
    tb_top.dma.wait_idle();
    tb_top.rc.table_delay[func_a] = 0;
    tb_top.idle(2000);
    if (!rejected.all_slverr()) fail("FIXED burst write not answered SLVERR");
    if (tb_top.rc.msix_log.size() == 0) fail("no MSI-X message");
  endtask

  // ==========================================================================
  // R8: one VF's cold writes against another VF's hits
  // ==========================================================================

  task automatic measure_hits(output longint took, input int count);
    ebl_axi_req reads[$];
    longint     begun;
    begun = cycle;
    for (int i = 0; i < count; i++)
      reads.push_back(tb_top.dma.read(128 + i % 64, va_of(func_b, i % 8) + 512 * ((i / 8) % 8), 3,
                                      func_b, PASID));
    took = 0;
    foreach (reads[i]) begin
      tb_top.dma.wait_done(reads[i]);
      if (reads[i].done_cycle - begun > took) took = reads[i].done_cycle - begun;
    end
  endtask

  task automatic test_miss_isolation();
    longint alone;
    longint shared;
    int     count;
    count = tb_top.full ? 512 : 128;
    tb_top.drv.reg_write(0, REG_CPL_TIMEOUT, 32'h0000_4000);
    map_pages(func_b, 0, 8);
    for (int p = 0; p < 10; p++)
      tb_top.drv.map_page(func_a, PASID, va_of(func_a, 8 * p), pa_of(func_a, 8 * p), PAGE_4K);
    tb_top.drv.sync(func_a);
    latency_min = 300;
    latency_max = 300;
    for (int p = 0; p < 8; p++) void'(tb_top.dma.read(p, va_of(func_b, p), 0, func_b, PASID));
    tb_top.dma.wait_idle();

    measure_hits(alone, count);
    tb_top.rc.table_delay[func_a] = 1200;
    for (int p = 0; p < 10; p++)
      void'(tb_top.dma.write(p, va_of(func_a, 8 * p) + 256, 1, func_a, PASID, -1, p));
    tb_top.idle(300);
    measure_hits(shared, count);
    tb_top.dma.wait_idle();
    tb_top.rc.table_delay[func_a] = 0;
    note($sformatf("hit reads of function %0d: %0d cycles alone, %0d beside misses", func_b, alone,
                   shared));
    if (real'(alone) < 0.9 * real'(shared))
      fail($sformatf("function %0d kept %.1f%% of its hit throughput beside another's misses",
                     func_b, 100.0 * alone / shared));
  endtask

  // ==========================================================================
  // R9: the WAIT interrupt follows its status write
  // ==========================================================================

  task automatic test_wait_irq_order();
    longint took;
    longint status_seq[$];
    longint msi_seq[$];
    tb_top.drv.cmd_ring_setup(func_a, 16);
    tb_top.drv.msix_setup(func_a, 5);
    for (int i = 0; i < 4; i++) begin
      tb_top.drv.cmd_wait(func_a, 32'h0000_0E09 + i, 1, 5);
      tb_top.drv.wait_status_is(func_a, 32'h0000_0E09 + i, took);
    end
    tb_top.idle(2000);

    // the k-th interrupt of the vector follows the k-th status write
    foreach (tx_log[j]) begin
      if (!tx_log[j].is_mwr()) continue;
      if ({tx_log[j].addr[63:2], 2'b00} == tb_top.drv.wait_status[func_a])
        status_seq.push_back(tx_log[j].seq);
      if (tx_log[j].addr == msi_addr(func_a, 5)) msi_seq.push_back(tx_log[j].seq);
    end
    if (status_seq.size() != 4 || msi_seq.size() != 4)
      fail($sformatf("%0d status writes and %0d interrupts for four WAITs", status_seq.size(),
                     msi_seq.size()));
    foreach (msi_seq[k])
      if (k < status_seq.size() && msi_seq[k] < status_seq[k])
        fail($sformatf("WAIT %0d: interrupt TLP %0d before its status write TLP %0d", k,
                       msi_seq[k], status_seq[k]));
  endtask

  // ==========================================================================
  // R11: a window read waits for a doorbell written before it
  // ==========================================================================

  task automatic test_doorbell_then_read();
    bit [31:0] data;
    int        status;
    mm_latency_min = 150;
    mm_latency_max = 250;
    for (int i = 0; i < 8; i++) begin
      int     first;
      longint read_at;
      longint bell_b;
      first = tb_top.gpu.write_log.size();
      tb_top.drv.mmio_write(func_a, 2, 4 * i, 32'hCAFE_0000 + i);
      tb_top.drv.mmio_read(func_a, 0, 16'h2100 + 8 * i, data, status);
      read_at = -1;
      bell_b  = -1;
      foreach (tb_top.gpu.read_log[j])
        if (tb_top.gpu.read_log[j].addr == 16'h2100 + 8 * i &&
            tb_top.gpu.read_log[j].func == func_a)
          read_at = tb_top.gpu.read_log[j].cycle;
      for (int j = first; j < tb_top.gpu.write_log.size(); j++)
        if (tb_top.gpu.write_log[j].addr == MM_DOORBELL_BASE + 4 * i &&
            tb_top.gpu.write_log[j].func == func_a)
          bell_b = tb_top.gpu.write_log[j].b_cycle;
      if (status != CPL_SC) fail($sformatf("window read %0d answered status %0d", i, status));
      if (bell_b < 0 || read_at < 0 || read_at <= bell_b)
        fail($sformatf("doorbell %0d: window read at cycle %0d, doorbell B at %0d", i, read_at,
                       bell_b));
    end
    mm_latency_min = 1;
    mm_latency_max = 20;
  endtask

  // ==========================================================================
  // S2: head timeout while the walk is outstanding
  // ==========================================================================

  task automatic test_head_timeout_walk();
    allow_event(ERR_CPL_UNEXPECT);
    allow_event(ERR_CPL_TIMEOUT);
    map_pages(func_a, 0, 8);
    map_pages(func_b, 0, 16);
    tb_top.drv.sync(func_b);
    for (int p = 0; p < 16; p++) void'(tb_top.dma.read(p, va_of(func_b, p), 0, func_b, PASID));
    tb_top.dma.wait_idle();

    // the table completion comes at a different tick phase each round
    for (int round = 0; round < 4; round++) begin
      ebl_axi_req head;
      ebl_axi_req writes[$];
      tb_top.idle(int'(timeout_cycles / 32) * round + 7 * round);
      tb_top.rc.hold_tables[func_a] = 1;
      head = tb_top.dma.new_req(1'b0, 40 + round, va_of(func_a, round), 0, func_a, PASID);
      head.may_error = 1;
      tb_top.dma.submit(head);
      tb_top.dma.wait_done(head);
      if (!head.all_slverr()) fail($sformatf("round %0d: head read not answered SLVERR", round));
      for (int i = 0; i < 16; i++)
        writes.push_back(tb_top.dma.write(64 + i, va_of(func_b, i) + 1024 * (round % 4), 1, func_b,
                                          PASID, -1, 100 * round + i));
      tb_top.rc.hold_tables[func_a] = 0;
      tb_top.rc.release_held(2 * round);
      tb_top.dma.wait_idle();
    end
    tb_top.idle(int'(2 * timeout_cycles));
  endtask

  // ==========================================================================
  // S3: one VF's failing table reads leave internal tags for the others
  // ==========================================================================

  task automatic test_int_tag_cap();
    ebl_axi_req wave[$];
    int         count;
    count = tb_top.full ? 256 : 64;
    allow_event(ERR_CPL_UR);
    allow_event(ERR_CPL_TIMEOUT);
    map_pages(func_a, 0, 64);
    for (int p = 0; p < 64; p++)
      tb_top.drv.map_page(func_b, PASID, va_of(func_b, 512 * p), pa_of(func_b, p), PAGE_4K);
    tb_top.drv.sync(func_b);
    table_read_fails[func_a] = 1;
    for (int phase = 0; phase < 2; phase++) begin
      tb_top.rc.table_inject[func_a] = phase == 0 ? INJ_UR : INJ_DROP;
      for (int i = 0; i < count; i++) begin
        void'(tb_top.dma.read(i % 32, va_of(func_a, i % 64), 0, func_a, PASID));
        if (i % 2 == 0)
          wave.push_back(tb_top.dma.read(32 + i % 32,
                                         va_of(func_b, 512 * ((i / 2 + 32 * phase) % 64)), 0,
                                         func_b, PASID));

        // the healthy function's cold walks go in waves of eight
        if (wave.size() == 8) begin
          foreach (wave[k]) tb_top.dma.wait_done(wave[k]);
          wave.delete();
        end
      end
      tb_top.dma.wait_idle();
    end
    tb_top.rc.table_inject[func_a] = INJ_NONE;
    table_read_fails[func_a] = 0;
  endtask

  // ==========================================================================
  // S4: a VF at its write-line quota leaves W open for the others
  // ==========================================================================

  task automatic test_wline_quota_isolation();
    ebl_axi_req blocked[$];
    ebl_axi_req others[$];
    bit         avail_dropped;
    longint     begun;
    map_pages(func_a, 0, 4);
    map_pages(func_b, 0, 16);
    tb_top.drv.reg_write(0, int'(REG_WLINE_QUOTA) + 4 * func_a, 32);
    tb_top.drv.sync(0);
    for (int p = 0; p < 16; p++) void'(tb_top.dma.read(p, va_of(func_b, p), 0, func_b, PASID));
    tb_top.dma.wait_idle();

    table_read_fails[func_a]     = 1;
    tb_top.rc.hold_tables[func_a] = 1;
    allow_event(ERR_CPL_TIMEOUT);
    for (int i = 0; i < 3; i++)
      blocked.push_back(tb_top.dma.write(i, va_of(func_a, i), 31, func_a, PASID));
    while (!blocked[0].accepted) @(posedge tb_top.clk);
    avail_dropped = 0;
    repeat (200) begin
      @(posedge tb_top.clk);
      if (!tb_top.dma_wr_avail[func_a]) avail_dropped = 1;
    end
    if (!avail_dropped)
      fail($sformatf("write-available of function %0d stayed high at its quota", func_a));

    begun = cycle;
    for (int i = 0; i < 16; i++)
      others.push_back(tb_top.dma.write(32 + i, va_of(func_b, i), 7, func_b, PASID, -1, i));
    foreach (others[i]) tb_top.dma.wait_done(others[i], 4000);
    note($sformatf("writes of function %0d done %0d cycles after issue", func_b, cycle - begun));
    if (cycle - begun > 4000)
      fail($sformatf("writes of function %0d waited behind another's quota", func_b));
    tb_top.dma.wait_idle();
    tb_top.rc.hold_tables[func_a] = 0;
    tb_top.rc.held.delete();
    table_read_fails[func_a] = 0;
  endtask

  // ==========================================================================
  // S5: old completions after rst_n alone
  // ==========================================================================

  task automatic test_reset_late_cpl();
    ebl_axi_req next;
    int         pending;
    longint     written;
    map_pages(func_a, 0, 16);
    map_pages(func_a, 200, 1);
    tb_top.drv.sync(func_a);
    for (int p = 0; p < 8; p++) void'(tb_top.dma.read(p, va_of(func_a, p), 0, func_a, PASID));
    tb_top.dma.wait_idle();

    // one read and one walk at the host when the block is reset
    latency_min = int'(timeout_cycles / 2);
    latency_max = int'(timeout_cycles / 2) + 200;
    void'(tb_top.dma.read(1, va_of(func_a, 0), 3, func_a, PASID));
    void'(tb_top.dma.read(2, va_of(func_a, 200), 0, func_a, PASID));
    tb_top.idle(300);
    pending = tb_top.rc.schedule.size();
    if (pending < 2) fail("the read and the walk are not both at the host at the reset");
    tb_top.reset_in_traffic();
    foreach (tb_top.rc.schedule[i])
      expect_event(rid_func(tb_top.rc.schedule[i].tlp.requester), ERR_CPL_UNEXPECT);
    latency_min = 100;
    latency_max = 300;

    // the driver restores the timeout, the engine offers a read at once
    tb_top.set_timeout(TIMEOUT);
    written = cycle;
    honour_avail = 0;
    tables(func_a);
    map_pages(func_a, 0, 16);
    tb_top.drv.sync(func_a);
    next = tb_top.dma.read(1, va_of(func_a, 0), 3, func_a, PASID);
    tb_top.wait_quarantine();
    tb_top.dma.wait_done(next);
    honour_avail = 1;
    if (tb_top.addr_ready_cycle < 0)
      fail("AXI address ready never rose after the reset");
    else if (tb_top.addr_ready_cycle - written < QUAR_TICKS * (timeout_cycles / TIMEOUT_TICKS))
      fail($sformatf("AXI address ready %0d cycles after the timeout was set, under 17 ticks",
                     tb_top.addr_ready_cycle - written));
    if (next.accept_cycle > tb_top.addr_ready_cycle + 1)
      fail($sformatf("read offered through the quarantine taken at %0d, ready rose at %0d",
                     next.accept_cycle, tb_top.addr_ready_cycle));
    tb_top.idle(2000);
  endtask

  // ==========================================================================
  // Run one case
  // ==========================================================================

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "test_r1_cold_head";
    tb_top.test_name = case_name;
    tb_top.start(100, 300, TIMEOUT);
    func_a = tb_top.NF > 1 ? 1 : 0;
    func_b = tb_top.NF > 2 ? 2 : 0;
    phys = tb_top.drv.alloc_data(64'h100_0000, 64'h20_0000);
    tables(func_a);
    if (func_b != func_a) tables(func_b);
    tb_top.drv.sync(func_a);
    if (func_a == func_b && case_name != "test_r1_cold_head" &&
        case_name != "test_wait_irq_order" &&
        case_name != "test_doorbell_then_read" && case_name != "test_msix_after_parked_write")
      fail($sformatf("%s needs two VFs", case_name));

    case (case_name)
      "test_r1_cold_head":            test_r1_cold_head();
      "test_fence_inv_inv_wait":      test_fence_inv_inv_wait();
      "test_fence_independent":       test_fence_independent();
      "test_late_cpl_after_flr":      test_late_cpl_after_flr();
      "test_flr_walk_late_cpl":       test_flr_walk_late_cpl();
      "test_msix_after_parked_write": test_msix_after_parked_write();
      "test_miss_isolation":          test_miss_isolation();
      "test_wait_irq_order":          test_wait_irq_order();
      "test_doorbell_then_read":      test_doorbell_then_read();
      "test_head_timeout_walk":       test_head_timeout_walk();
      "test_int_tag_cap":             test_int_tag_cap();
      "test_wline_quota_isolation":   test_wline_quota_isolation();
      "test_reset_late_cpl":          test_reset_late_cpl();
      default: fail($sformatf("no case %s", case_name));
    endcase
    tb_top.finish_test();
  end

endmodule
