// ============================================================================
// ebl_fence_order.sv : WAIT status write against earlier DMA traffic
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int        PASID     = 3;
  localparam addr_t     VA        = 64'h0000_4000_0000_0000;
  localparam addr_t     MOVED     = 64'h40_0000;
  localparam bit [31:0] TIMEOUT   = 32'h0000_2000;
  localparam int        READ_LEN  = 3;
  localparam int        WRITE_LEN = 7;
  localparam int        HEAD_W    = 12;

  // completion latency of the held read, all below the 8192-cycle timeout
  localparam int HOLD_CYCLES[11] = '{48, 120, 160, 200, 240, 280, 320, 400, 700, 1500, 3500};

  // doorbell delay after AW acceptance, against MWrs spaced by credit returns
  localparam int RING_DELAYS[6] = '{0, 100, 250, 450, 700, 1000};
  localparam int CREDIT_GAP     = 250;

  int    func_a;
  addr_t phys;
  int    base_latency_min;
  int    base_latency_max;

  // ==========================================================================
  // Port monitor
  // ==========================================================================

  // transmitted headers and their edges
  typedef struct {
    longint    at;
    ebl_tlp    tlp;
    bit [31:0] first_dw;
  } port_tlp_t;

  bit        watching;
  port_tlp_t sent[$];

  `include "ebl_cpl_monitor.svh"
  `include "ebl_case_common.svh"

  always @(posedge tb_top.clk) begin
    if (watching && tb_top.rst_n && tb_top.tx_valid && tb_top.tx_ready) begin
      for (int s = 0; s < SEGS; s++) begin
        if (tb_top.tx_sop[s]) begin
          ebl_tlp tlp;
          tlp = new();
          tlp.unpack(tb_top.tx_hdr[HDR_W * s +: HDR_W]);
          sent.push_back('{clock_edges, tlp, tb_top.tx_data[SEG_W * s +: 32]});
        end
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic addr_t va_of(int page);
    return VA + addr_t'(func_a) * 64'h10_0000_0000 + addr_t'(page) * 4096;
  endfunction

  function automatic addr_t pa_of(int page);
    return phys + addr_t'(page) * 4096;
  endfunction

  function automatic bit to_status(ebl_tlp tlp);
    return tlp.is_mwr() && {tlp.addr[63:2], 2'b00} == tb_top.drv.wait_status[func_a];
  endfunction

  function automatic bit in_range(ebl_tlp tlp, addr_t low, addr_t high);
    return !tlp.is_cpl() && rid_func(tlp.requester) == func_a && tlp.first_byte() >= low &&
        tlp.first_byte() < high;
  endfunction

  // log index of a status write
  function automatic int status_index(bit [31:0] value);
    for (int i = tx_log.size() - 1; i >= 0; i--)
      if (to_status(tx_log[i]) && tx_log[i].payload.size() != 0 && tx_log[i].payload[0] == value)
        return i;
    return -1;
  endfunction

  // edge of a status write
  function automatic longint status_edge(bit [31:0] value, longint from);
    foreach (sent[i])
      if (sent[i].at >= from && to_status(sent[i].tlp) && sent[i].first_dw == value)
        return sent[i].at;
    return -1;
  endfunction

  function automatic int next_slot();
    return tb_top.drv.cmd_tail[func_a];
  endfunction

  function automatic void check_attributes(ebl_tlp tlp, string what);
    if (tlp.attr[ATTR_RO] || tlp.attr[ATTR_IDO])
      fail($sformatf("%s with RO %0b IDO %0b: %s", what, tlp.attr[ATTR_RO], tlp.attr[ATTR_IDO],
                     tlp.sprint()));
  endfunction

  // A posted request may pass an earlier posted request only with RO set, or
  // with IDO set and another requester ID.
  function automatic bit may_pass(ebl_tlp later, ebl_tlp earlier);
    if (later.attr[ATTR_RO]) return 1;
    return later.attr[ATTR_IDO] && later.requester != earlier.requester;
  endfunction

  function automatic longint first_cpl_edge(bit tags[int], longint from);
    foreach (received[i])
      if (received[i].at >= from && rid_func(received[i].tlp.requester) == func_a &&
          tags.exists(int'(received[i].tlp.tag)))
        return received[i].at;
    return -1;
  endfunction

  function automatic longint last_cpl_edge(bit tags[int], longint from, longint last);
    longint found;
    found = -1;
    foreach (received[i])
      if (received[i].at >= from && received[i].at <= last &&
          rid_func(received[i].tlp.requester) == func_a && tags.exists(int'(received[i].tlp.tag)))
        found = received[i].at;
    return found;
  endfunction

  // status write count and attributes
  function automatic void check_status_writes(int waits);
    int count;
    count = 0;
    foreach (tx_log[i]) begin
      if (!to_status(tx_log[i])) continue;
      count++;
      check_attributes(tx_log[i], "status write");
    end
    if (count != waits) fail($sformatf("%0d status writes for %0d WAITs", count, waits));
  endfunction

  task automatic warm(int page);
    ebl_axi_req req;
    req = tb_top.dma.read(0, va_of(page), 0, func_a, PASID);
    tb_top.dma.wait_done(req);
  endtask

  // run pages and command ring
  task automatic map_runs(int runs);
    for (int p = 0; p < runs; p++)
      tb_top.drv.map_page(func_a, PASID, va_of(p), pa_of(p), PAGE_4K);
    tb_top.drv.cmd_ring_setup(func_a, 64);
    tb_top.drv.sync(func_a);
  endtask

  // warm-up and log mark
  task automatic start_run(int run, output addr_t old_pa, output int mark,
                           output longint start_edge);
    old_pa = pa_of(run);
    warm(run);
    tb_top.idle(100);
    mark       = tx_log.size();
    start_edge = clock_edges;
  endtask

  // ==========================================================================
  // Status write behind a translated read
  // ==========================================================================

  // The read's MRd leaves with the host holding its completion for a fixed
  // time. INV, INV and WAIT of its page are rung once the MRd is at the
  // host, and the completion latency is swept across their execution.
  task automatic behind_read(int run, int hold, output bit inv_while_open);
    ebl_axi_req read;
    ebl_axi_req after;
    ebl_tlp     mrds[$];
    bit         tags[int];
    bit [31:0]  value;
    bit [31:0]  data;
    addr_t      old_pa;
    longint     start_edge;
    longint     done_edge;
    longint     cpl_edge;
    longint     write_edge;
    longint     dma_reads;
    longint     took;
    int         mark;
    int         bytes;
    int         second;
    int         index;
    string      outcome;

    value          = 32'h5E20_0000 + run;
    inv_while_open = 0;
    start_run(run, old_pa, mark, start_edge);

    // read with its completion held
    dma_reads   = tb_top.rc.dma_reads;
    latency_min = hold;
    latency_max = hold;
    read = tb_top.dma.read(5, va_of(run), READ_LEN, func_a, PASID);
    bytes = 0;
    while (bytes < read.bytes() || tb_top.rc.dma_reads - dma_reads < mrds.size()) begin
      @(posedge tb_top.clk);
      for (; mark < tx_log.size(); mark++)
        if (tx_log[mark].is_mrd() && in_range(tx_log[mark], old_pa, old_pa + 4096)) begin
          mrds.push_back(tx_log[mark]);
          tags[int'(tx_log[mark].tag)] = 1;
          bytes += tx_log[mark].req_bytes();
        end
      if (read.done) break;
    end
    latency_min = base_latency_min;
    latency_max = base_latency_max;

    // remap, INV, INV and WAIT
    tb_top.drv.map_page(func_a, PASID, va_of(run), old_pa + MOVED, PAGE_4K);
    tb_top.drv.cmd_push(func_a, tb_top.drv.make_cmd(CMD_INV_RANGE, PASID, va_of(run), 0), 0);
    second = next_slot();
    tb_top.drv.cmd_push(func_a, tb_top.drv.make_cmd(CMD_INV_RANGE, PASID, va_of(run), 0), 0);
    tb_top.drv.cmd_wait(func_a, value, 0);

    // No completion of the read has been taken when a poll returns, so the
    // second INV and the WAIT must still be waiting for it.
    while (!read.done) begin
      tb_top.drv.reg_read(func_a, REG_CMD_HEAD, data);
      if (read.done || first_cpl_edge(tags, start_edge) >= 0) break;
      if (data[HEAD_W-1:0] == second) begin
        inv_while_open = 1;
      end else if (data[HEAD_W-1:0] != second - 1) begin
        fail($sformatf("hold %0d: CMD_HEAD %0d with the read outstanding, second INV at %0d",
                       hold, data[HEAD_W-1:0], second));
        break;
      end
    end

    tb_top.dma.wait_done(read, 4 * timeout_cycles);
    done_edge = clock_edges;
    tb_top.drv.wait_status_is(func_a, value, took, 4 * timeout_cycles);
    tb_top.idle(200);

    // status write after last completion
    cpl_edge   = last_cpl_edge(tags, start_edge, done_edge);
    write_edge = status_edge(value, start_edge);
    index      = status_index(value);
    if (inv_while_open) outcome = "first INV done with the read outstanding";
    else outcome = "read back before the first INV";
    note($sformatf("hold %0d: %0d MRd, last completion at edge %0d, status write at %0d, %s",
                   hold, mrds.size(), cpl_edge, write_edge, outcome));
    if (mrds.size() == 0) fail($sformatf("hold %0d: no MRd of the read in the log", hold));
    if (cpl_edge < 0) fail($sformatf("hold %0d: no completion of the read taken", hold));
    if (write_edge < 0 || index < 0) begin
      fail($sformatf("hold %0d: no status write %h", hold, value));
    end else begin
      if (write_edge <= cpl_edge)
        fail($sformatf("hold %0d: status write at edge %0d, last completion taken at %0d", hold,
                       write_edge, cpl_edge));
      for (int i = index + 1; i < tx_log.size(); i++)
        if (in_range(tx_log[i], old_pa, old_pa + 4096))
          fail($sformatf("hold %0d: TLP to the old frame after the status write: %s", hold,
                         tx_log[i].sprint()));
    end

    // read from the new frame
    after = tb_top.dma.read(6, va_of(run), 0, func_a, PASID);
    tb_top.dma.wait_done(after);
  endtask

  task automatic test_cex_status_behind_read();
    bit open;
    int open_runs;

    map_runs($size(HOLD_CYCLES));

    open_runs = 0;
    foreach (HOLD_CYCLES[i]) begin
      behind_read(i, HOLD_CYCLES[i], open);
      open_runs += open;
    end
    note($sformatf("%0d of %0d runs saw the first INV done with the read outstanding", open_runs,
                   $size(HOLD_CYCLES)));
    if (open_runs == 0) fail("no run executed an INV while the read was outstanding");
    check_status_writes($size(HOLD_CYCLES));
  endtask

  // ==========================================================================
  // Status write after a DMA write
  // ==========================================================================

  // Posted credits admit one full MWr at a time and return slowly, so the
  // write's MWrs leave one by one while INV and WAIT of its page execute.
  task automatic after_write(int run, int delay, output bit inv_while_open);
    ebl_axi_req write;
    ebl_axi_req after;
    ebl_tlp     status;
    bit [31:0]  value;
    bit [31:0]  data;
    addr_t      old_pa;
    longint     start_edge;
    longint     write_edge;
    longint     last_edge;
    longint     took;
    int         mark;
    int         wait_index;
    int         index;
    int         mwrs;
    int         passed;
    int         before_ring;
    string      outcome;

    value          = 32'h5E40_0000 + run;
    inv_while_open = 0;
    start_run(run, old_pa, mark, start_edge);

    write = tb_top.dma.write(7, va_of(run), WRITE_LEN, func_a, PASID, -1, 40 + run);
    while (!write.accepted) @(posedge tb_top.clk);
    tb_top.idle(delay);

    // remap, INV and WAIT
    tb_top.drv.map_page(func_a, PASID, va_of(run), old_pa + MOVED, PAGE_4K);
    tb_top.drv.cmd_push(func_a, tb_top.drv.make_cmd(CMD_INV_RANGE, PASID, va_of(run), 0), 0);
    wait_index = next_slot();
    tb_top.drv.cmd_wait(func_a, value, 0);

    // WAIT held behind unsent MWrs
    while (write.sent_bytes < write.total_bytes) begin
      tb_top.drv.reg_read(func_a, REG_CMD_HEAD, data);
      if (write.sent_bytes >= write.total_bytes) break;
      if (data[HEAD_W-1:0] == wait_index) begin
        inv_while_open = 1;
      end else if (data[HEAD_W-1:0] != wait_index - 1) begin
        fail($sformatf("delay %0d: CMD_HEAD %0d with %0d bytes of the write unsent, WAIT at %0d",
                       delay, data[HEAD_W-1:0], write.total_bytes - write.sent_bytes, wait_index));
        break;
      end
    end

    tb_top.drv.wait_status_is(func_a, value, took, 4 * timeout_cycles);
    tb_top.dma.wait_done(write);
    tb_top.idle(200);

    // MWrs ahead of the status write
    index = status_index(value);
    write_edge = status_edge(value, start_edge);
    if (index < 0 || write_edge < 0) begin
      fail($sformatf("delay %0d: no status write %h", delay, value));
      return;
    end
    status = tx_log[index];
    mwrs        = 0;
    passed      = 0;
    last_edge   = -1;
    before_ring = -1;
    for (int i = mark; i < tx_log.size(); i++) begin
      if (before_ring < 0 && tx_log[i].is_mrd() &&
          tx_log[i].addr >= tb_top.drv.cmd_base[func_a] &&
          tx_log[i].addr < tb_top.drv.cmd_base[func_a] + 64 * CMD_BYTES)
        before_ring = mwrs;
      if (!tx_log[i].is_mwr() || !in_range(tx_log[i], old_pa, old_pa + 4096)) continue;
      mwrs++;
      check_attributes(tx_log[i], "DMA write");
      if (i > index)
        fail($sformatf("delay %0d: MWr of the write after the status write: %s", delay,
                       tx_log[i].sprint()));
      else if (may_pass(status, tx_log[i]))
        passed++;
    end
    foreach (sent[i])
      if (sent[i].at >= start_edge && sent[i].tlp.is_mwr() &&
          in_range(sent[i].tlp, old_pa, old_pa + 4096))
        last_edge = sent[i].at;
    if (inv_while_open) outcome = "INV done with MWrs unsent";
    else outcome = "INV after the last MWr";
    note($sformatf("delay %0d: %0d MWr, %0d before the command read, last at edge %0d, %s %0d, %s",
                   delay, mwrs, before_ring, last_edge, "status write at", write_edge, outcome));
    if (mwrs == 0) fail($sformatf("delay %0d: no MWr of the write in the log", delay));
    if (last_edge >= write_edge)
      fail($sformatf("delay %0d: status write at edge %0d, the write's last MWr at %0d", delay,
                     write_edge, last_edge));
    if (passed != 0)
      fail($sformatf("delay %0d: a reordering host may place the status write before %0d MWr",
                     delay, passed));

    after = tb_top.dma.read(6, va_of(run), 0, func_a, PASID);
    tb_top.dma.wait_done(after);
  endtask

  task automatic test_cex_status_after_write();
    bit open;
    int open_runs;

    map_runs($size(RING_DELAYS));
    credit_delay_min = CREDIT_GAP;
    credit_delay_max = CREDIT_GAP;

    open_runs = 0;
    foreach (RING_DELAYS[i]) begin
      after_write(i, RING_DELAYS[i], open);
      open_runs += open;
    end
    note($sformatf("%0d of %0d runs saw the INV done with MWrs of the write unsent", open_runs,
                   $size(RING_DELAYS)));
    if (open_runs == 0) fail("no run executed the INV while the write had MWrs unsent");
    check_status_writes($size(RING_DELAYS));
  endtask

  // ==========================================================================
  // Run one case
  // ==========================================================================

  initial begin
    case_select("test_cex_status_behind_read");

    // posted data credits for one 256-byte MWr at a time
    if (case_name == "test_cex_status_after_write") tb_top.ctl.set_credits(FC_POSTED, 32, 16, 0);
    tb_top.start(40, 80, TIMEOUT);
    base_latency_min = latency_min;
    base_latency_max = latency_max;
    func_a = tb_top.NF > 1 ? 1 : 0;
    phys = tb_top.drv.alloc_data(64'h100_0000, 64'h20_0000);
    tb_top.drv.setup_pasid_table(func_a, 16);
    void'(tb_top.drv.add_pasid(func_a, PASID));
    tb_top.drv.sync(func_a);
    watching = 1;

    case (case_name)
      "test_cex_status_behind_read": test_cex_status_behind_read();
      "test_cex_status_after_write": test_cex_status_after_write();
      default: fail($sformatf("no case %s", case_name));
    endcase
    tb_top.finish_test();
  end

endmodule
