// ============================================================================
// ebl_pf_cap_ring.sv : page streams at the prefetch cap beside ring WAITs
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam bit [31:0] TIMEOUT      = 32'h0001_0000;
  localparam addr_t     VA           = 64'h0000_6000_0000_0000;
  localparam int        FUNCS        = 2;
  localparam int        PASIDS       = 3;
  localparam int        STREAMS      = FUNCS * PASIDS;
  localparam int        DEPTH        = 8;
  localparam int        PAGES        = 1536;
  localparam int        RING_ENTRIES = 32;
  localparam int        FLT_ENTRIES  = 64;
  localparam int        MIN_PAGES    = 64;

  // host latencies in cycles
  localparam int        DATA_MIN     = 270;
  localparam int        DATA_MAX     = 400;
  localparam int        TABLE_MIN    = 800;
  localparam int        TABLE_MAX    = 1600;
  localparam int        RING_MIN     = 20;
  localparam int        RING_MAX     = 60;

  // software writes the next WAIT this many cycles after the last status
  localparam int        REFILL_MAX   = 40;

  localparam longint    WAIT_LIMIT   = 40000;
  localparam longint    READ_LIMIT   = 2 * TIMEOUT + 4000;

  `include "ebl_case_common.svh"

  // the PF and one VF
  int     funcs[FUNCS] = '{0, 3};
  int     cycles = 60000;
  int     active_pasids = PASIDS;
  addr_t  phys;
  longint stop_cycle;

  longint reads_issued[STREAMS];
  longint reads_checked[STREAMS];
  longint latency_sum[STREAMS];
  longint latency_max[STREAMS];
  longint waits_issued[FUNCS];
  longint waits_written[FUNCS];

  // ==========================================================================
  // Address plan
  // ==========================================================================

  function automatic int func_of(int stream);
    return funcs[stream / PASIDS];
  endfunction

  function automatic int pasid_of(int stream);
    return 1 + stream % PASIDS;
  endfunction

  function automatic addr_t va_of(int stream, int page);
    return VA + addr_t'(func_of(stream)) * 64'h10_0000_0000 +
           addr_t'(pasid_of(stream)) * 64'h4000_0000 + addr_t'(page) * 4096;
  endfunction

  function automatic addr_t pa_of(int stream, int page);
    return phys + (addr_t'(stream) * PAGES + addr_t'(page)) * 4096;
  endfunction

  // ==========================================================================
  // Table and ring latencies
  // ==========================================================================

  // a new table latency every cycle
  always @(posedge tb_top.clk)
    foreach (funcs[i]) tb_top.rc.table_delay[funcs[i]] = $urandom_range(TABLE_MAX, TABLE_MIN);

  // The host model answers ring reads with the DMA latency, so its answer is
  // turned off and the line is returned here within the shorter ring latency.
  function automatic void answer_ring_read(ebl_tlp request);
    ebl_tlp reply;
    reply = tb_top.rc.new_cpl(request, request.first_byte(), request.req_bytes(),
                              request.req_bytes(), 1'b1);
    tb_top.rc.push_scheduled(cycle + $urandom_range(RING_MAX, RING_MIN), reply);
  endfunction

  // ==========================================================================
  // Internal tags seen at the ports
  // ==========================================================================

  // A function's internal tag counts from its table or ring read on the
  // transmit port to that read's completion on the receive port. The block
  // holds each tag for longer than that, so the count never exceeds its own.
  int     port_held[MAX_FUNCS];
  int     port_max[MAX_FUNCS];
  longint cap_cycles[MAX_FUNCS];
  longint ring_at_cap[MAX_FUNCS];
  longint ring_reads[MAX_FUNCS];
  longint table_reads[MAX_FUNCS];
  int     ring_open[MAX_FUNCS];
  bit     ring_tags[int];

  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && tb_top.tx_valid && tb_top.tx_ready) begin
      for (int s = 0; s < SEGS; s++) begin
        ebl_tlp tlp;
        int     f;
        if (!tb_top.tx_sop[s]) continue;
        tlp = new();
        tlp.unpack(tb_top.tx_hdr[HDR_W * s +: HDR_W]);
        if (!tlp.is_mrd() || int'(tlp.tag) < tb_top.NUM_TAGS) continue;
        f = rid_func(tlp.requester);
        if (f < 0 || f >= MAX_FUNCS) continue;
        port_held[f]++;
        if (port_held[f] > port_max[f]) port_max[f] = port_held[f];
        if (tlp.addr >= RING_BASE && tlp.addr < RING_END) begin
          ring_reads[f]++;
          ring_open[f]++;
          ring_tags[int'(tlp.tag)] = 1;
          answer_ring_read(tlp);
        end else begin
          table_reads[f]++;
        end
      end
    end

    if (tb_top.rst_n && tb_top.rx_valid && tb_top.rx_ready) begin
      for (int s = 0; s < SEGS; s++) begin
        ebl_tlp tlp;
        int     f;
        if (!tb_top.rx_sop[s]) continue;
        tlp = new();
        tlp.unpack(tb_top.rx_hdr[HDR_W * s +: HDR_W]);
        if (!tlp.is_cpl() || int'(tlp.tag) < tb_top.NUM_TAGS) continue;
        f = rid_func(tlp.requester);
        if (f < 0 || f >= MAX_FUNCS) continue;

        // the read's last completion
        if (tlp.bc_bytes() > 4 * tlp.len_dw()) continue;
        if (port_held[f] > 0) port_held[f]--;
        if (ring_tags.exists(int'(tlp.tag))) begin
          ring_tags.delete(int'(tlp.tag));
          ring_open[f]--;
        end
      end
    end

    foreach (funcs[i]) begin
      int f;
      f = funcs[i];
      if (port_held[f] > INT_TAG_CAP)
        fail($sformatf("function %0d has %0d internal-tag reads open, above its cap of %0d", f,
                       port_held[f], INT_TAG_CAP));
      if (port_held[f] >= INT_TAG_PF_CAP) begin
        cap_cycles[f]++;
        if (ring_open[f] > 0) ring_at_cap[f]++;
      end
    end
  end

  // ==========================================================================
  // Functions
  // ==========================================================================

  task automatic program_function(int index);
    int f;
    f = funcs[index];
    tb_top.drv.setup_pasid_table(f, 16);
    for (int p = 0; p < PASIDS; p++) begin
      int stream;
      stream = index * PASIDS + p;
      void'(tb_top.drv.add_pasid(f, pasid_of(stream)));
      for (int page = 0; page < PAGES; page++)
        tb_top.drv.map_page(f, pasid_of(stream), va_of(stream, page), pa_of(stream, page),
                            PAGE_4K);
    end
    tb_top.drv.fault_ring_setup(f, FLT_ENTRIES);
    tb_top.rc.drop_rings[f] = 1;
    tb_top.drv.cmd_ring_setup(f, RING_ENTRIES);
    tb_top.drv.sync(f);
  endtask

  // ==========================================================================
  // Page streams
  // ==========================================================================

  // The beat read back must be the host's bytes at the page the test mapped.
  function automatic void check_read(ebl_axi_req req, int stream, int page);
    addr_t pa;
    pa = pa_of(stream, page);
    if (req.resp.size() != 1 || req.rdata.size() != 1) begin
      fail($sformatf("stream %0d page %0d: %0d responses", stream, page, req.resp.size()));
      return;
    end
    if (req.resp[0] != AXI_OKAY) begin
      fail($sformatf("stream %0d page %0d: RRESP %0d", stream, page, req.resp[0]));
      return;
    end
    for (int lane = 0; lane < 128; lane++) begin
      if (req.rdata[0][8 * lane +: 8] !== host.read_byte(pa + lane)) begin
        fail($sformatf("stream %0d page %0d lane %0d: data %h, expected %h", stream, page, lane,
                       req.rdata[0][8 * lane +: 8], host.read_byte(pa + lane)));
        return;
      end
    end
  endfunction

  task automatic finish_read(ebl_axi_req req, int stream, int page);
    tb_top.dma.wait_done(req, READ_LIMIT);
    if (!req.done) return;
    check_read(req, stream, page);
    reads_checked[stream]++;
    latency_sum[stream] += req.done_cycle - req.issue_cycle;
    if (req.done_cycle - req.issue_cycle > latency_max[stream])
      latency_max[stream] = req.done_cycle - req.issue_cycle;
  endtask

  function automatic ebl_axi_req issue(int stream, int slot, int page);
    reads_issued[stream]++;
    return tb_top.dma.read(DEPTH * stream + slot, va_of(stream, page), 0, func_of(stream),
                           pasid_of(stream));
  endfunction

  // one read at the start of each page in turn, DEPTH of them open on
  // DEPTH IDs of the stream's own
  task automatic run_stream(int stream);
    ebl_axi_req open[DEPTH];
    int         open_page[DEPTH];
    int         page;
    int         slot;
    page = 0;
    slot = 0;
    while (cycle < stop_cycle) begin
      if (open[slot] != null) begin
        finish_read(open[slot], stream, open_page[slot]);
        if (!open[slot].done) return;
      end
      open[slot]      = issue(stream, slot, page);
      open_page[slot] = page;
      page = (page + 1) % PAGES;
      slot = (slot + 1) % DEPTH;
    end
    for (int i = 0; i < DEPTH; i++) begin
      if (open[slot] != null) finish_read(open[slot], stream, open_page[slot]);
      slot = (slot + 1) % DEPTH;
    end
  endtask

  // ==========================================================================
  // Command rings
  // ==========================================================================

  // one WAIT in flight, the next written soon after the last status
  task automatic run_ring(int index);
    int f;
    f = funcs[index];
    while (cycle < stop_cycle) begin
      bit [31:0] value;
      longint    begun;
      value = 32'h5700_0000 | (f << 16) | (waits_issued[index] & 16'hFFFF);
      tb_top.drv.cmd_wait(f, value);
      waits_issued[index]++;
      begun = cycle;
      while (host.read32(tb_top.drv.wait_status[f]) != value) begin
        @(posedge tb_top.clk);
        if (cycle - begun > WAIT_LIMIT) begin
          fail($sformatf("function %0d: WAIT %h not written within %0d cycles", f, value,
                         WAIT_LIMIT));
          return;
        end
      end
      waits_written[index]++;
      tb_top.idle($urandom_range(REFILL_MAX, 0));
    end
  endtask

  // ==========================================================================
  // End checks
  // ==========================================================================

  task automatic expect_reg(int f, int offset, string name, bit [31:0] want,
                            bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] value;
    tb_top.drv.reg_read(f, offset, value);
    if ((value & mask) != want)
      fail($sformatf("function %0d: %s reads %h, expected %h under mask %h", f, name, value,
                     want, mask));
  endtask

  task automatic check_idle();
    foreach (funcs[i]) begin
      int        f;
      bit [31:0] tail;
      f    = funcs[i];
      tail = tb_top.drv.cmd_tail[f];
      expect_reg(f, REG_ERR_STATUS, "ERR_STATUS", 0);
      expect_reg(f, REG_ERR_FIRST, "ERR_FIRST", 0);
      expect_reg(f, REG_ERR_LOST, "ERR_LOST", 0);
      expect_reg(f, REG_CMD_STATUS, "CMD_STATUS", 0);
      expect_reg(f, REG_CMD_TAIL, "CMD_TAIL", tail);
      expect_reg(f, REG_CMD_HEAD, "CMD_HEAD", tail);
      expect_reg(f, REG_FLT_TAIL, "FLT_TAIL", 0);
      expect_reg(f, REG_FLT_STATUS, "FLT_STATUS", 0);
      expect_reg(f, REG_DMA_STATUS, "DMA_STATUS", 32'h4000_0000, 32'h7FFF_FFFF);
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  // Two functions each stream the pages of three PASIDs, so that the walker
  // prefetches leaf lines up to the cap of seven internal tags, while each
  // ring keeps one WAIT in flight and its line reads take tags beside the
  // waiting prefetches.
  task automatic test_pf_cap_ring();
    ebl_axi_req warm[STREAMS];
    longint     traffic_begin;
    longint     at_cap;

    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("pasids=%d", active_pasids));
    void'($value$plusargs("first_func=%d", funcs[0]));
    void'($value$plusargs("second_func=%d", funcs[1]));
    if (funcs[0] == funcs[1] || funcs[0] >= tb_top.NF || funcs[1] >= tb_top.NF ||
        active_pasids < 1 || active_pasids > PASIDS) begin
      fail($sformatf("functions %0d and %0d with %0d PASIDs do not fit a build of %0d functions",
                     funcs[0], funcs[1], active_pasids, tb_top.NF));
      return;
    end
    phys = tb_top.drv.alloc_data(addr_t'(STREAMS) * PAGES * 4096, 64'h20_0000);
    foreach (funcs[i]) program_function(i);

    // upper-level entries of every region
    for (int s = 0; s < STREAMS; s++) warm[s] = issue(s, 0, 0);
    for (int s = 0; s < STREAMS; s++) finish_read(warm[s], s, 0);
    note("upper levels warm");

    traffic_begin = cycle;
    stop_cycle    = cycle + cycles;
    for (int s = 0; s < STREAMS; s++) begin
      automatic int stream = s;
      if (s % PASIDS >= active_pasids) continue;
      fork
        run_stream(stream);
      join_none
    end
    foreach (funcs[i]) begin
      automatic int index = i;
      fork
        run_ring(index);
      join_none
    end
    wait fork;
    note($sformatf("traffic ended %0d cycles after it began", cycle - traffic_begin));

    // prefetches still in flight end within a table read
    tb_top.settle();
    tb_top.idle(2 * TABLE_MAX);
    check_idle();

    for (int s = 0; s < STREAMS; s++) begin
      if (reads_checked[s] != reads_issued[s])
        fail($sformatf("stream %0d: %0d of %0d reads answered", s, reads_checked[s],
                       reads_issued[s]));
      if (s % PASIDS < active_pasids && reads_issued[s] < MIN_PAGES)
        fail($sformatf("stream %0d read only %0d pages", s, reads_issued[s]));
    end
    at_cap = 0;
    foreach (funcs[i]) begin
      int f;
      f = funcs[i];
      at_cap += ring_at_cap[f];
      if (waits_written[i] != waits_issued[i])
        fail($sformatf("function %0d: %0d of %0d WAITs written", f, waits_written[i],
                       waits_issued[i]));
      note($sformatf("function %0d: %0d WAITs, %0d ring reads, %0d table reads", f,
                     waits_written[i], ring_reads[f], table_reads[f]));
      note($sformatf("function %0d: %0d cycles at seven internal tags or more, %0d with a %s",
                     f, cap_cycles[f], ring_at_cap[f], "ring read open"));
      note($sformatf("function %0d: at most %0d internal tags", f, port_max[f]));
    end
    if (at_cap == 0) fail("no ring read was open while its function held seven internal tags");
    for (int s = 0; s < STREAMS; s++) begin
      longint mean;
      mean = reads_checked[s] > 0 ? latency_sum[s] / reads_checked[s] : 0;
      note($sformatf("stream %0d: %0d reads, latency %0d on average and %0d at most", s,
                     reads_checked[s], mean, latency_max[s]));
    end
  endtask

  initial begin
    case_select("test_pf_cap_ring");
    tb_top.start(DATA_MIN, DATA_MAX, TIMEOUT);
    case_begin(case_name);
    case (case_name)
      "test_pf_cap_ring": test_pf_cap_ring();
      default: fail($sformatf("no case %s", case_name));
    endcase
    case_end();
    tb_top.finish_test();
  end

endmodule
