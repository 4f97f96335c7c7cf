// ============================================================================
// ebl_random_engines.svh : traffic engines of the random test
// ============================================================================

  // ==========================================================================
  // DMA engine
  // ==========================================================================

  function automatic ebl_axi_req random_read(int f);
    addr_t va;
    int    len;
    int    pasid;
    int    pick;
    pick  = $urandom_range(no_faults ? 85 : 99, 0);
    if (small_pages && pick >= 62 && pick < 86) pick = $urandom_range(61, 0);
    pasid = $urandom_range(pasids_used, 1);
    if (pick < 50) va = va_page($urandom_range(READ_PAGES - 1, 0));
    else if (pick < 62) va = va_page(REMAP_FIRST + $urandom_range(REMAP_PAGES - 1, 0));
    else if (pick < 74) va = VA_64K + addr_t'($urandom_range(15, 0)) * 4096;
    else if (pick < 86) va = VA_2M + addr_t'($urandom_range(511, 0)) * 4096;
    else if (pick < 94) va = va_page(FAULT_FIRST + $urandom_range(FAULT_PAGES - 1, 0));
    else begin
      va    = va_page($urandom_range(READ_PAGES - 1, 0));
      pasid = $urandom_range(1, 0) ? BAD_PASID : RANGE_PASID;
    end
    va += $urandom_range(4095, 0);

    // mostly inside the page, now and then across it
    len = $urandom_range(31, 0);
    if ($urandom_range(99, 0) >= 3)
      while (len > 0 && (va & 64'hFFF) + addr_t'(len + 1) * 128 - (va & 127) > 4096) len--;
    count(pick >= 86 ? "faulting read" : "read");
    return tb_top.dma.read(random_id(f), va, len, f, pasid);
  endfunction

  // a write of a page no open write of f holds, or one that faults
  function automatic ebl_axi_req random_write(int f, output int page);
    addr_t      va;
    int         len;
    int         bytes;
    ebl_axi_req req;
    page = -1;
    if (!no_faults && $urandom_range(99, 0) < 6) begin
      va = va_page(FAULT_FIRST + $urandom_range(2, 0)) + $urandom_range(4095, 0);
      count("faulting write");
      return tb_top.dma.write(random_id(f), va, 0, f, $urandom_range(pasids_used, 1), -1, $urandom());
    end
    for (int tries = 0; tries < 8 && page < 0; tries++) begin
      int candidate;
      candidate = $urandom_range(WRITE_PAGES - 1, 0);
      if (!write_busy[f][candidate]) page = candidate;
    end
    if (page < 0) return null;
    va  = va_page(WRITE_FIRST + page) + $urandom_range(4095, 0);
    len = $urandom_range(31, 0);
    while (len > 0 && (va & 64'hFFF) + addr_t'(len + 1) * 128 - (va & 127) > 4096) len--;
    req = tb_top.dma.new_req(1'b1, random_id(f), va, len, f, $urandom_range(pasids_used, 1));
    bytes = req.bytes();
    if (len > 0) bytes = $urandom_range(bytes, bytes - 127);
    else bytes = $urandom_range(bytes, 1);
    tb_top.dma.fill_write(req, bytes, $urandom());
    write_busy[f][page] = 1;
    tb_top.dma.submit(req);
    count("write");
    return req;
  endfunction

  task automatic track(int f, ebl_axi_req req, int page, bit strict, int serial);
    while (!req.done) @(posedge tb_top.clk);
    if ($test$plusargs("trace_dma"))
      note($sformatf("%s offered %0d taken %0d answered %0d resp %0d", req.sprint(), req.issue_cycle,
                     req.accept_cycle, req.first_resp_cycle, req.resp.size() ? req.resp[0] : -1));
    foreach (open_reads[i])
      if (open_reads[i] == req) begin
        open_reads.delete(i);
        break;
      end
    if (!req.write && req.any_slverr() &&
        req.first_resp_cycle - req.accept_cycle >= earliest_deadline())
      timed_out_until[f] = cycle + drain_bound;
    if (strict && disrupt_serial[f] == serial) check_deadline_answer(req);
    open_dma[f]--;
    dma_open--;
    if (page >= 0) write_busy[f][page] = 0;
  endtask

  // ==========================================================================
  // Deadlines
  // ==========================================================================

  // Shares are bounded and waits are not, so a request that waits at
  // its function's head or on the link for eight ticks is answered SLVERR,
  // and a read whose tag times out logs CPL_TIMEOUT. A request with no
  // injected error, fault or reset to explain an SLVERR may therefore get
  // one, but never before its deadline can have passed.
  function automatic longint earliest_deadline();
    return (TIMEOUT_TICKS - 1) * timeout_cycles / TIMEOUT_TICKS;
  endfunction

  function automatic void check_deadline_answer(ebl_axi_req req);
    bit     unexplained;
    longint took;
    if (req.exp_error) return;
    unexplained = 0;
    foreach (req.resp[beat])
      if (req.resp[beat] != AXI_OKAY && (req.write ||
          ((beat >= req.must_error.size() || !req.must_error[beat]) &&
           (beat >= req.might_error.size() || !req.might_error[beat]))))
        unexplained = 1;
    strict_answers++;
    if (!unexplained) return;
    deadline_answers++;
    took = req.first_resp_cycle - req.accept_cycle;
    if (took < earliest_deadline())
      fail($sformatf("%s answered SLVERR %0d cycles after acceptance, before its deadline at %0d",
                     req.sprint(), took, earliest_deadline()));
    else if ($test$plusargs("trace_dma"))
      note($sformatf("%s answered SLVERR at its deadline, %0d cycles after acceptance",
                     req.sprint(), took));
  endfunction

  // The walker serves eight walks at a time, so only some functions send DMA
  // at once; the set moves on so that every function takes its turn.
  localparam int PER_FUNC    = 3;
  localparam int TURN_CYCLES = 3000;

  task automatic rotate_active();
    int order[$];
    int next;
    for (int f = 0; f < func_count; f++) if (!inv_func[f]) order.push_back(f);
    order.shuffle();
    next = 0;
    while (!stop_all) begin
      for (int f = 0; f < func_count; f++) active[f] = inv_func[f];
      for (int i = 0; i < active_count - 4 && order.size() != 0; i++) begin
        active[order[next]] = 1;
        next = (next + 1) % order.size();
      end
      tb_top.idle(TURN_CYCLES);
    end
  endtask

  task automatic dma_engine();
    while (!stop_all) begin
      int         f;
      ebl_axi_req req;
      f = $urandom_range(func_count - 1, 0);
      if (active[f] && !busy[f] && !hold_engines && open_dma[f] < PER_FUNC &&
          dma_open < active_count * PER_FUNC) begin
        int page;
        page = -1;
        if ($urandom_range(1, 0)) req = mark_recent(random_read(f));
        else req = mark_recent(random_write(f, page));
        if (req != null) begin
          bit strict;
          strict = !req.may_error;
          req.may_error = 1;
          if (!req.write) open_reads.push_back(req);
          open_dma[f]++;
          dma_open++;
          fork
            automatic int serial = disrupt_serial[f];
            track(f, req, page, strict, serial);
          join_none
        end
      end
      if ($urandom_range(3, 0) == 0) @(posedge tb_top.clk);
    end
  endtask

  // ==========================================================================
  // Host engine: registers, window and doorbells
  // ==========================================================================

  task automatic host_op(int f);
    bit [31:0] data;
    int        status;
    int        pick;
    host_open[f]++;
    pick = $urandom_range(99, 0);
    if (pick < 25) begin
      tb_top.drv.mmio_read(f, 0, int'(REG_FUNC_ID), data, status);
      if (status != CPL_SC || data[FUNC_W-1:0] != f)
        fail($sformatf("FUNC_ID of function %0d answered status %0d data %h", f, status, data));
      count("register read");
    end else if (pick < 55) begin
      int offset;
      offset = 16'h3000 + 8 * f;
      window_value[f] = $urandom();
      tb_top.drv.mmio_write(f, 0, offset, window_value[f]);
      tb_top.drv.mmio_read(f, 0, offset, data, status);
      if (status != CPL_SC || data != window_value[f])
        fail($sformatf("window read of function %0d answered status %0d data %h, wrote %h", f,
                       status, data, window_value[f]));
      count("window write and read");
    end else if (pick < 90) begin
      int burst;
      burst = $urandom_range(32, 4);
      for (int i = 0; i < burst; i++) begin
        int bell;
        bell = $urandom_range(15, 0);
        bell_value[f][bell]   = $urandom();
        bell_written[f][bell] = 1;
        tb_top.drv.mmio_write(f, 2, 4 * bell, bell_value[f][bell]);
      end
      count("doorbell burst");
    end else begin
      expect_event(f, ERR_UR_REQUEST);
      tb_top.drv.mmio_read(f, 0, 'h404, data, status);
      if (status != CPL_UR) fail($sformatf("unmapped read of function %0d answered %0d", f, status));
      count("unmapped read");
    end
    host_open[f]--;
  endtask

  task automatic host_engine();
    while (!stop_all) begin
      int f;
      f = $urandom_range(func_count - 1, 0);
      if (!busy[f] && !hold_engines) host_op(f);
      tb_top.idle($urandom_range(60, 1));
    end
  endtask

  // ==========================================================================
  // Interrupt engine
  // ==========================================================================

  task automatic irq_engine();
    if ($test$plusargs("no_irq")) return;
    while (!stop_all) begin
      int f;
      f = $urandom_range(func_count - 1, 0);
      if (!busy[f] && !hold_engines && tb_top.irq.queue.size() < 4) begin
        tb_top.irq.raise(f, $urandom_range(VECTORS_USED - 2, 0));
        count("interrupt");
      end
      tb_top.idle($urandom_range(200, 20));
    end
  endtask

  // ==========================================================================
  // Lost error events
  // ==========================================================================

  // An overdue event must be counted in ERR_LOST of its function. The
  // register is read once the function is free and cleared after the read.
  task automatic lost_engine();
    lost_reads_on = 1;
    forever begin
      int        f;
      bit [31:0] data;
      int        status;
      bit        pending;
      while (lost_suspects.size() == 0) @(posedge tb_top.clk);
      f = lost_suspects[0].func;
      while (busy[f] || hold_engines) @(posedge tb_top.clk);
      pending = 0;
      foreach (lost_suspects[i]) if (lost_suspects[i].func == f) pending = 1;
      if (!pending) continue;
      host_open[f]++;
      tb_top.drv.mmio_read(f, 0, int'(REG_ERR_LOST), data, status);
      if (status != CPL_SC) fail($sformatf("ERR_LOST read of function %0d answered %0d", f, status));
      tb_top.drv.mmio_write(f, 0, int'(REG_ERR_LOST), 32'h1);
      settle_lost(f, status == CPL_SC && data[0]);
      host_open[f]--;
      count("ERR_LOST read");
    end
  endtask

  // ==========================================================================
  // Table changes, invalidation and WAIT
  // ==========================================================================

  function automatic longint status_seq(int f, bit [31:0] value);
    for (int i = tx_log.size() - 1; i >= 0; i--)
      if (tx_log[i].is_mwr() && {tx_log[i].addr[63:2], 2'b00} == tb_top.drv.wait_status[f] &&
          tx_log[i].payload[0] == value)
        return tx_log[i].seq;
    return -1;
  endfunction

  // no read of f leaves for the old frame after the WAIT that fenced it
  function automatic void check_fence(int f, addr_t old_frame, longint after, string what);
    foreach (tx_log[i])
      if (tx_log[i].seq > after && tx_log[i].is_mrd() &&
          rid_func(tx_log[i].requester) == f && tx_log[i].first_byte() >> 12 == old_frame >> 12)
        fail($sformatf("%s: read of the old frame after the WAIT: %s", what, tx_log[i].sprint()));
  endfunction

  task automatic inv_engine(int f);
    int serial;
    serial = 0;
    while (!stop_all) begin
      int        index;
      addr_t     old_frame;
      bit [31:0] value;
      longint    took;
      longint    seq;
      int        op;
      tb_top.idle($urandom_range(8000, 2000));
      if (busy[f] || hold_engines || stop_all) continue;
      inv_active[f] = 1;

      // one remapped page moves to its other frame of the same bytes
      index     = $urandom_range(REMAP_PAGES - 1, 0);
      old_frame = remap_pa(f, index);
      remap_alt[f][index] = !remap_alt[f][index];
      for (int p = 1; p <= PASIDS; p++)
        tb_top.drv.map_page(f, p, va_page(REMAP_FIRST + index), remap_pa(f, index), PAGE_4K, 1, 0);
      op = $urandom_range(9, 0);
      op = op < 7 ? 0 : op < 9 ? 1 : 2;
      if ($test$plusargs("trace_inv"))
        note($sformatf("function %0d moves page %0d, invalidation kind %0d", f, REMAP_FIRST + index, op));
      for (int p = 1; p <= PASIDS; p++) begin
        if (op == 0) tb_top.drv.inv_range(f, p, va_page(REMAP_FIRST + index), 0);
        else if (op == 1) tb_top.drv.inv_pasid(f, p);
      end
      if (op == 2) tb_top.drv.inv_func(f);
      value = 32'h5A00_0000 | (f << 16) | serial++;
      tb_top.drv.cmd_wait(f, value, $urandom_range(1, 0), VECTORS_USED - 1);
      tb_top.drv.wait_status_is(f, value, took, 4 * timeout_cycles + 20000);
      count("invalidation and WAIT");
      if ($test$plusargs("trace_inv"))
        note($sformatf("WAIT of function %0d done after %0d cycles", f, took));
      tb_top.idle(20);
      seq = status_seq(f, value);
      if (seq < 0) fail($sformatf("WAIT status %h of function %0d not seen on the link", value, f));
      else check_fence(f, old_frame, seq, $sformatf("WAIT %h of function %0d", value, f));
      inv_active[f] = 0;
    end
  endtask
