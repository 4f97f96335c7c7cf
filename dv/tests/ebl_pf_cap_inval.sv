// ============================================================================
// ebl_pf_cap_inval.sv : prefetch cap beside a busy command ring
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam bit [31:0] TIMEOUT      = 32'h0001_0000;
  localparam addr_t     VA           = 64'h0000_6000_0000_0000;
  localparam int        FUNCS        = 2;

  // The block follows at least four streams at once, so two per function
  // keep every stream followed and both functions at the prefetch cap.
  localparam int        STREAMS      = 2;
  localparam int        PAGES        = 1536;
  localparam int        DEPTH        = 8;
  localparam int        RING         = 32;
  localparam int        RING_LOW     = 20;
  localparam int        RING_HIGH    = 60;
  localparam int        TABLE_LOW    = 800;
  localparam int        TABLE_HIGH   = 1600;
  localparam int        GAP_SHORT    = 10;
  localparam int        GAP_HIGH     = 40;
  localparam int        BATCHES      = 2;
  localparam int        INV_GAP_LOW  = 10000;
  localparam int        INV_GAP_HIGH = 16000;
  localparam int        STATUS_SLOTS = 1024;

  // Remapped pages lie this far ahead of a stream's next read, inside the
  // reach of its prefetches, and never among its reads in flight.
  localparam int        AHEAD_LOW    = 8;
  localparam int        AHEAD_HIGH   = 40;

  `include "ebl_case_common.svh"

  class ebl_batch;
    int        slot;
    bit [31:0] value;
    longint    pushed;
    int        streams[$];
    int        pages[$];
  endclass

  int     traffic = 60000;
  longint next_inv[FUNCS];
  int     funcs[FUNCS];
  addr_t  phys;
  addr_t  status_base[FUNCS];
  int     wait_serial[FUNCS];
  int     waits_done[FUNCS];
  bit     flipped[FUNCS][STREAMS][PAGES];
  bit     pending[FUNCS][STREAMS][PAGES];
  longint next_read[FUNCS][STREAMS];
  longint reads_done[FUNCS][STREAMS];
  longint latency_sum[FUNCS];
  longint latency_max[FUNCS];
  bit     traffic_on;
  bit     tables_slow;
  int     counts[string];

  // ==========================================================================
  // Address plan
  // ==========================================================================

  function automatic int pasid_of(int s);
    return 5 + 3 * s;
  endfunction

  function automatic addr_t va_of(int fi, int s, int page);
    return VA + addr_t'(fi) * 64'h10_0000_0000 + addr_t'(s) * 64'h1_0000_0000 +
           addr_t'(page) * 4096;
  endfunction

  // two frames a page, one for each mapping
  function automatic addr_t pa_of(int fi, int s, int page, bit flip);
    return phys + ((addr_t'(fi * STREAMS + s) * PAGES + addr_t'(page)) * 2 + flip) * 4096;
  endfunction

  function automatic void count(string what, int by = 1);
    if (!counts.exists(what)) counts[what] = 0;
    counts[what] += by;
  endfunction

  // ==========================================================================
  // Host latencies
  // ==========================================================================

  // DMA and command-line reads take the short latency of tb_top.start
  always @(posedge tb_top.clk)
    if (tables_slow)
      foreach (funcs[fi]) tb_top.rc.table_delay[funcs[fi]] = $urandom_range(TABLE_HIGH, TABLE_LOW);

  // ==========================================================================
  // Internal-tag reads at the link
  // ==========================================================================

  int     int_open[MAX_FUNCS];
  int     int_open_max[MAX_FUNCS];
  int     int_tag_func[int];
  addr_t  int_tag_addr[int];
  longint int_tag_cycle[int];
  longint ring_reads_at[MAX_FUNCS][INT_TAG_CAP + 1];
  longint cycles_at[MAX_FUNCS][INT_TAG_CAP + 1];

  function automatic bit terminates(ebl_tlp cpl);
    return cpl.status != CPL_SC || !cpl.has_data() || cpl.bc_bytes() <= 4 * cpl.len_dw();
  endfunction

  always @(posedge tb_top.clk) begin
    if (traffic_on)
      foreach (funcs[fi]) cycles_at[funcs[fi]][int_open[funcs[fi]] > INT_TAG_CAP ? INT_TAG_CAP :
                                                int_open[funcs[fi]]]++;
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
        if (tlp.addr >= RING_BASE && tlp.addr < RING_END)
          ring_reads_at[f][int_open[f] > INT_TAG_CAP ? INT_TAG_CAP : int_open[f]]++;
        if (int_tag_func.exists(int'(tlp.tag)))
          fail($sformatf("internal tag %0d reissued before its completion: %s", tlp.tag,
                         tlp.sprint()));
        int_tag_func[int'(tlp.tag)]  = f;
        int_tag_addr[int'(tlp.tag)]  = tlp.addr;
        int_tag_cycle[int'(tlp.tag)] = cycle;
        int_open[f]++;
        if (int_open[f] > int_open_max[f]) int_open_max[f] = int_open[f];
        if (int_open[f] > INT_TAG_CAP)
          fail($sformatf("function %0d has %0d internal-tag reads open, over the cap of %0d", f,
                         int_open[f], INT_TAG_CAP));
      end
    end
    if (tb_top.rst_n && tb_top.rx_valid && tb_top.rx_ready) begin
      for (int s = 0; s < SEGS; s++) begin
        ebl_tlp tlp;
        int     tag;
        if (!tb_top.rx_sop[s]) continue;
        tlp = new();
        tlp.unpack(tb_top.rx_hdr[HDR_W * s +: HDR_W]);
        tag = int'(tlp.tag);
        if (!tlp.is_cpl() || !int_tag_func.exists(tag) || !terminates(tlp)) continue;
        int_open[int_tag_func[tag]]--;
        int_tag_func.delete(tag);
      end
    end
  end

  // ==========================================================================
  // Setup
  // ==========================================================================

  task automatic program_function(int fi);
    int f;
    f = funcs[fi];
    tb_top.drv.setup_pasid_table(f, 16);
    for (int s = 0; s < STREAMS; s++) begin
      void'(tb_top.drv.add_pasid(f, pasid_of(s)));
      for (int page = 0; page < PAGES; page++)
        tb_top.drv.map_page(f, pasid_of(s), va_of(fi, s, page), pa_of(fi, s, page, 0), PAGE_4K);
    end
    tb_top.drv.fault_ring_setup(f, 64);
    tb_top.drv.cmd_ring_setup(f, RING);
    status_base[fi] = tb_top.drv.alloc_ring(4 * STATUS_SLOTS);
    add_write_region(status_base[fi], 4 * STATUS_SLOTS, $sformatf("WAIT status f%0d", f));
    tb_top.drv.sync(f);
  endtask

  // one read of each region fills the upper-level entries of its walks
  task automatic warm();
    ebl_axi_req reads[$];
    for (int fi = 0; fi < FUNCS; fi++)
      for (int s = 0; s < STREAMS; s++)
        reads.push_back(tb_top.dma.read((fi * STREAMS + s) * DEPTH, va_of(fi, s, 0), 0, funcs[fi],
                                        pasid_of(s)));
    foreach (reads[i]) begin
      tb_top.dma.wait_done(reads[i], 2 * timeout_cycles);
      if (!all_resp(reads[i], AXI_OKAY)) fail($sformatf("%s not answered OKAY", reads[i].sprint()));
    end
  endtask

  // ==========================================================================
  // Streams
  // ==========================================================================

  // the beat holds the start of the page under the mapping the read was sent for
  function automatic void check_beat(int fi, int s, ebl_axi_req req, int page, bit flip);
    addr_t pa;
    pa = pa_of(fi, s, page, flip);
    if (!all_resp(req, AXI_OKAY) || req.rdata.size() != 1) begin
      fail($sformatf("%s page %0d not answered OKAY with one beat", req.sprint(), page));
      return;
    end
    for (int lane = 0; lane < 128; lane++) begin
      if (req.rdata[0][8 * lane +: 8] !== host.read_byte(pa + lane)) begin
        fail($sformatf("%s page %0d lane %0d: %h, expected %h from %h (%s mapping)", req.sprint(),
                       page, lane, req.rdata[0][8 * lane +: 8], host.read_byte(pa + lane), pa,
                       flip ? "second" : "first"));
        return;
      end
    end
  endfunction

  // One beat at the start of every page in turn, up to DEPTH reads in flight
  // on DEPTH IDs of the stream's own. A page whose new mapping is not yet
  // fenced by a WAIT is not read until the WAIT has written its status.
  task automatic stream(int fi, int s);
    ebl_axi_req slot[DEPTH];
    int         slot_page[DEPTH];
    bit         slot_flip[DEPTH];
    int         id_base;
    int         f;
    f       = funcs[fi];
    id_base = (fi * STREAMS + s) * DEPTH;
    forever begin
      bit open;
      open = 0;
      for (int k = 0; k < DEPTH; k++) begin
        if (slot[k] == null) continue;
        if (slot[k].done) begin
          check_beat(fi, s, slot[k], slot_page[k], slot_flip[k]);
          reads_done[fi][s]++;
          latency_sum[fi] += slot[k].done_cycle - slot[k].issue_cycle;
          if (slot[k].done_cycle - slot[k].issue_cycle > latency_max[fi])
            latency_max[fi] = slot[k].done_cycle - slot[k].issue_cycle;
          slot[k] = null;
        end else if (cycle - slot[k].issue_cycle > 2 * timeout_cycles) begin
          fail($sformatf("%s page %0d open for %0d cycles", slot[k].sprint(), slot_page[k],
                         cycle - slot[k].issue_cycle));
          slot[k] = null;
        end else begin
          open = 1;
        end
      end
      if (!traffic_on && !open) break;
      for (int k = 0; k < DEPTH && traffic_on; k++) begin
        int page;
        if (slot[k] != null) continue;
        page = int'(next_read[fi][s] % PAGES);
        if (pending[fi][s][page]) begin
          count("stream held by a remap");
          break;
        end
        slot[k]      = tb_top.dma.read(id_base + k, va_of(fi, s, page), 0, f, pasid_of(s));
        slot_page[k] = page;
        slot_flip[k] = flipped[fi][s][page];
        next_read[fi][s]++;
      end
      @(posedge tb_top.clk);
    end
  endtask

  // ==========================================================================
  // Command ring
  // ==========================================================================

  // Forward distance of a page from the stream's next read. Pages of reads
  // in flight are just under PAGES away.
  function automatic int ahead_of(int fi, int s, int page);
    return (page - int'(next_read[fi][s] % PAGES) + PAGES) % PAGES;
  endfunction

  // New frames for the pages of an aligned range ahead of the stream. The
  // range's first page is returned.
  function automatic int remap_ahead(int fi, int s, int order, ebl_batch batch);
    int first;
    int size;
    size  = 1 << order;
    first = int'((next_read[fi][s] + $urandom_range(AHEAD_HIGH, AHEAD_LOW)) % PAGES);
    first = (first + size - 1) / size * size;
    if (first + size > PAGES) first = 0;
    for (int page = first; page < first + size; page++) begin
      if (pending[fi][s][page] || ahead_of(fi, s, page) < AHEAD_LOW / 2 ||
          ahead_of(fi, s, page) > PAGES - 2 * DEPTH)
        continue;
      flipped[fi][s][page] = !flipped[fi][s][page];
      pending[fi][s][page] = 1;
      tb_top.drv.map_page(funcs[fi], pasid_of(s), va_of(fi, s, page),
                          pa_of(fi, s, page, flipped[fi][s][page]), PAGE_4K);
      batch.streams.push_back(s);
      batch.pages.push_back(page);
      count("pages remapped");
    end
    return first;
  endfunction

  // software delay, half of them short
  task automatic pause();
    tb_top.idle($urandom_range(1, 0) ? $urandom_range(GAP_SHORT, 0) : $urandom_range(GAP_HIGH, 0));
  endtask

  task automatic push(int fi, ebl_cmd_t cmd, bit ring_now);
    tb_top.drv.cmd_push(funcs[fi], cmd, ring_now);
    count("tail writes", ring_now);
    if (ring_now) pause();
  endtask

  // A WAIT, behind one or two invalidations of the function's streams every
  // INV_GAP_LOW to INV_GAP_HIGH cycles. An invalidation costs its stream a
  // walk from the root, so they are kept rare enough for the streams to
  // return to the prefetch cap between them. The tail is moved after some
  // commands so that the ring reads its line often.
  task automatic push_batch(int fi, ebl_batch batch);
    int     invs;
    int     pick;
    addr_t  status;
    invs = 0;
    if (cycle >= next_inv[fi]) begin
      invs = $urandom_range(99, 0) < 30 ? 2 : 1;
      next_inv[fi] = cycle + $urandom_range(INV_GAP_HIGH, INV_GAP_LOW);
    end
    for (int i = 0; i < invs; i++) begin
      ebl_cmd_t cmd;
      int       s;
      int       order;
      int       first;
      s    = $urandom_range(STREAMS - 1, 0);
      pick = $urandom_range(99, 0);
      if (pick < 45) begin
        order = $urandom_range(3, 0);
        first = remap_ahead(fi, s, order, batch);
        cmd   = tb_top.drv.make_cmd(CMD_INV_RANGE, pasid_of(s), va_of(fi, s, first), order);
        count("INV_RANGE of remapped pages");
      end else if (pick < 65) begin
        order = $urandom_range(6, 3);
        first = int'(next_read[fi][s] % PAGES) >> order << order;
        cmd   = tb_top.drv.make_cmd(CMD_INV_RANGE, pasid_of(s), va_of(fi, s, first), order);
        count("INV_RANGE at the stream");
      end else if (pick < 90) begin
        void'(remap_ahead(fi, s, $urandom_range(2, 0), batch));
        cmd = tb_top.drv.make_cmd(CMD_INV_PASID, pasid_of(s));
        count("INV_PASID");
      end else begin
        if ($urandom_range(1, 0)) void'(remap_ahead(fi, s, $urandom_range(2, 0), batch));
        cmd = tb_top.drv.make_cmd(CMD_INV_FUNC);
        count("INV_FUNC");
      end
      push(fi, cmd, $urandom_range(1, 0));
    end

    // every WAIT writes its own status slot
    batch.slot  = wait_serial[fi] % STATUS_SLOTS;
    batch.value = 32'h5C00_0000 | (funcs[fi] << 16) | (wait_serial[fi] & 16'hFFFF);
    wait_serial[fi]++;
    status = status_base[fi] + addr_t'(4 * batch.slot);
    host.write32(status, 32'h0);
    batch.pushed = cycle;
    push(fi, tb_top.drv.make_cmd(CMD_WAIT, 0, status, batch.value), 1);
    count("WAIT");
  endtask

  // Software keeps two batches on the ring. A WAIT that has written its
  // status frees the pages it fenced for the streams.
  task automatic software(int fi);
    ebl_batch open[$];
    longint   limit;
    limit = 2 * timeout_cycles + 20000;
    while (traffic_on || open.size() != 0) begin
      addr_t status;
      if (traffic_on && open.size() < BATCHES) begin
        ebl_batch batch;
        batch = new();
        push_batch(fi, batch);
        open.push_back(batch);
        continue;
      end
      status = status_base[fi] + addr_t'(4 * open[0].slot);
      if (host.read32(status) == open[0].value || cycle - open[0].pushed > limit) begin
        if (host.read32(status) == open[0].value) waits_done[fi]++;
        else fail($sformatf("function %0d: WAIT %h not written within %0d cycles", funcs[fi],
                            open[0].value, limit));
        foreach (open[0].pages[i]) pending[fi][open[0].streams[i]][open[0].pages[i]] = 0;
        void'(open.pop_front());
        pause();
        continue;
      end
      @(posedge tb_top.clk);
    end
  endtask

  // ==========================================================================
  // End state
  // ==========================================================================

  // every table or ring read of the function answered and DMA_STATUS idle
  task automatic wait_idle(int fi, output bit [31:0] status);
    longint begun;
    int     f;
    f     = funcs[fi];
    begun = cycle;
    forever begin
      while (int_open[f] != 0 && cycle - begun < 2 * timeout_cycles) @(posedge tb_top.clk);
      tb_top.drv.reg_read(f, REG_DMA_STATUS, status);
      if (int_open[f] == 0 && status[30] || cycle - begun >= 2 * timeout_cycles) return;
      tb_top.idle(100);
    end
  endtask

  task automatic check_idle();
    bit [31:0] data;
    tb_top.settle();
    for (int fi = 0; fi < FUNCS; fi++) begin
      int f;
      f = funcs[fi];
      wait_idle(fi, data);
      if (int_open[f] != 0) begin
        foreach (int_tag_func[tag])
          if (int_tag_func[tag] == f)
            note($sformatf("function %0d: read of %h on internal tag %0d open since cycle %0d", f,
                           int_tag_addr[tag], tag, int_tag_cycle[tag]));
        fail($sformatf("function %0d: %0d table or ring reads unanswered", f, int_open[f]));
      end
      if (data[8:0] != 0 || data[18:9] != 0 || data[28] || data[29] || !data[30])
        fail($sformatf("function %0d: DMA_STATUS %h, expected idle with nothing held", f, data));
      if (waits_done[fi] != wait_serial[fi])
        fail($sformatf("function %0d: %0d of %0d WAITs wrote their status", f, waits_done[fi],
                       wait_serial[fi]));
      tb_top.drv.reg_read(f, REG_CMD_HEAD, data);
      if (data[11:0] != 12'(tb_top.drv.cmd_tail[f]))
        fail($sformatf("function %0d: CMD_HEAD %0d, tail %0d", f, data[11:0],
                       tb_top.drv.cmd_tail[f]));
      tb_top.drv.reg_read(f, REG_CMD_STATUS, data);
      if (data != 0) fail($sformatf("function %0d: CMD_STATUS %h", f, data));
      tb_top.drv.reg_read(f, REG_ERR_STATUS, data);
      if (data != 0) fail($sformatf("function %0d: ERR_STATUS %h", f, data));
      tb_top.drv.reg_read(f, REG_FLT_TAIL, data);
      if (data != 0) fail($sformatf("function %0d: FLT_TAIL %0d, no fault expected", f, data));
      tb_top.drv.reg_read(f, REG_FLT_STATUS, data);
      if (data != 0) fail($sformatf("function %0d: FLT_STATUS %h", f, data));
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  task automatic test_pf_cap_inval();
    string report;
    int    vf;
    vf = tb_top.NUM_VFS == 63 ? 63 : 1;
    void'($value$plusargs("vf=%d", vf));
    void'($value$plusargs("cycles=%d", traffic));
    if (vf < 1 || vf > tb_top.NUM_VFS) begin
      fail($sformatf("VF %0d is not in this build", vf));
      return;
    end
    funcs[0] = 0;
    funcs[1] = vf;
    for (int fi = 0; fi < FUNCS; fi++) program_function(fi);
    tables_slow = 1;
    warm();
    note($sformatf("streams of functions %0d and %0d start", funcs[0], funcs[1]));

    traffic_on = 1;
    for (int fi = 0; fi < FUNCS; fi++) begin
      automatic int ffi = fi;
      next_inv[fi] = cycle + $urandom_range(INV_GAP_HIGH, INV_GAP_LOW);
      fork
        software(ffi);
      join_none
      for (int s = 0; s < STREAMS; s++) begin
        automatic int ss = s;
        fork
          stream(ffi, ss);
        join_none
      end
    end
    tb_top.idle(traffic);
    traffic_on = 0;
    wait fork;
    check_idle();

    for (int fi = 0; fi < FUNCS; fi++) begin
      int f;
      f = funcs[fi];
      report = "";
      for (int s = 0; s < STREAMS; s++) report = {report, $sformatf(" %0d", reads_done[fi][s])};
      note($sformatf("function %0d: reads%s, %0d WAITs, at most %0d table or ring reads open",
                     f, report, waits_done[fi], int_open_max[f]));
      report = "";
      for (int n = 0; n <= INT_TAG_CAP; n++)
        report = {report, $sformatf(" %0d:%0d", n, ring_reads_at[f][n])};
      note($sformatf("function %0d: command-line reads by reads already open%s", f, report));
      report = "";
      for (int n = 0; n <= INT_TAG_CAP; n++)
        report = {report, $sformatf(" %0d:%0d", n, cycles_at[f][n])};
      note($sformatf("function %0d: traffic cycles by table or ring reads open%s", f, report));
      begin
        longint total;
        total = 0;
        for (int s = 0; s < STREAMS; s++) total += reads_done[fi][s];
        note($sformatf("function %0d: read latency mean %0d max %0d, %0d table reads", f,
                       latency_sum[fi] / (total > 0 ? total : 1), latency_max[fi],
                       tb_top.rc.table_reads_func[f]));
      end
    end
    report = "";
    foreach (counts[what]) report = {report, $sformatf(" %s %0d,", what, counts[what])};
    note($sformatf("ran%s", report));

    // a command-line read that brings its function to the prefetch cap
    foreach (funcs[fi])
      if (ring_reads_at[funcs[fi]][INT_TAG_PF_CAP - 1] == 0)
        fail($sformatf("function %0d sent no command-line read with %0d table or ring reads open",
                       funcs[fi], INT_TAG_PF_CAP - 1));
  endtask

  initial begin
    case_select("test_pf_cap_inval");
    tb_top.start(RING_LOW, RING_HIGH, TIMEOUT);
    phys = tb_top.drv.alloc_data(addr_t'(FUNCS * STREAMS * PAGES * 2) * 4096, 64'h20_0000);
    case_begin(case_name);
    case (case_name)
      "test_pf_cap_inval": test_pf_cap_inval();
      default: fail($sformatf("no case %s", case_name));
    endcase
    case_end();
    tb_top.finish_test();
  end

endmodule
