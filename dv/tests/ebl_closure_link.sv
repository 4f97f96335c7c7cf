// ============================================================================
// ebl_closure_link.sv : beat packing, completion lanes, faults and resets
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam bit [31:0] TIMEOUT       = 32'h0000_2000;
  localparam int        PASID         = 1;
  localparam addr_t     WINDOW        = 64'h10_0000;

  // {sop, eop} of a beat that carries two TLPs
  localparam bit [3:0] SHAPE_BOTH_WHOLE  = 4'b11_11;
  localparam bit [3:0] SHAPE_END_START   = 4'b10_01;
  localparam bit [3:0] SHAPE_END_WHOLE   = 4'b10_11;
  localparam bit [3:0] SHAPE_WHOLE_START = 4'b11_01;

  int    funcs[$];
  addr_t base[MAX_FUNCS];

  `include "ebl_case_common.svh"

  // ==========================================================================
  // Events and tables
  // ==========================================================================

  task automatic wait_events(string what, longint limit = 20000);
    longint begun;
    begun = cycle;
    while (wanted_events.size() != 0 && cycle - begun < limit) @(posedge tb_top.clk);
    foreach (wanted_events[i])
      fail($sformatf("%s: no event of code %0d for function %0d", what, wanted_events[i].code,
                     wanted_events[i].func));
    wanted_events.delete();
  endtask

  task automatic tables(int f);
    tb_top.drv.pasid_table[f] = 0;
    tb_top.drv.roots.delete(tb_top.drv.root_key(f, PASID));
    tb_top.drv.setup_identity(f, PASID, base[f], WINDOW);
  endtask

  // ==========================================================================
  // Beats at the block ports
  // ==========================================================================

  int     tx_shapes[16];
  int     rx_shapes[16];
  longint last_beat = -1;

  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && tb_top.tx_valid && tb_top.tx_ready)
      tx_shapes[{tb_top.tx_sop, tb_top.tx_eop}]++;
    if (tb_top.rst_n && tb_top.rx_valid && tb_top.rx_ready)
      rx_shapes[{tb_top.rx_sop, tb_top.rx_eop}]++;
    if ((tb_top.rx_valid && tb_top.rx_ready) || (tb_top.tx_valid && tb_top.tx_ready))
      last_beat = cycle;
  end

  // waits for a beat in either direction, so a reset raised next lands in
  // mid-traffic
  task automatic wait_beat(string what);
    longint begun;
    begun = cycle;
    @(posedge tb_top.clk);
    while (last_beat != cycle && cycle - begun < 20000) @(posedge tb_top.clk);
    if (last_beat != cycle) fail($sformatf("%s: no TLP beat to reset in", what));
  endtask

  // ==========================================================================
  // Two TLPs in one transmit beat
  // ==========================================================================

  function automatic bit tx_pairs_seen();
    return tx_shapes[SHAPE_END_START] != 0 && tx_shapes[SHAPE_END_WHOLE] != 0 &&
           tx_shapes[SHAPE_WHOLE_START] != 0;
  endfunction

  // Writes of one, three and five segments beside one-segment reads and
  // register reads, and rounds of three-segment writes alone, queued while
  // the transmit side is held so that beats are formed from a full queue.
  // Rounds go on until every two-TLP arrangement has been sent.
  task automatic closure_tx_pairs();
    int sizes[3] = '{64, 192, 320};
    int slot;

    case_begin("closure_tx_pairs");
    foreach (funcs[i]) tables(funcs[i]);
    slot = 0;
    for (int round = 0; round < 6 || (round < 24 && !tx_pairs_seen()); round++) begin
      tb_top.ctl.tx_hold = 1'b1;
      for (int i = 0; i < 24; i++) begin
        int    f;
        int    bytes;
        addr_t at;
        f     = funcs[i % funcs.size()];
        bytes = round % 2 ? 192 : sizes[(i + round / 2) % 3];
        at    = base[f] + 64'h8_0000 + addr_t'(slot % 512) * 512;
        slot++;
        void'(tb_top.dma.write(64 * f + i % 32, at, (bytes - 1) / 128, f, PASID, bytes, slot));
        if (i % 3 == 0 && round % 2 == 0)
          void'(tb_top.dma.read(64 * f + 32 + i % 32, base[f] + addr_t'(slot % 128) * 4096, 0, f,
                                PASID));
        if (i % 4 == 0 && round % 2 == 0)
          fork
            automatic int func = f;
            begin
              bit [31:0] data;
              int        status;
              tb_top.drv.mmio_read(func, 0, REG_FUNC_ID, data, status);
            end
          join_none
      end
      tb_top.idle(300);
      tb_top.ctl.tx_hold = 1'b0;
      tb_top.dma.wait_idle();
      wait fork;
    end
    $display("EBL_MEASURE tx_two_tlp_beats both_whole %0d end_start %0d end_whole %0d whole_start %0d",
             tx_shapes[SHAPE_BOTH_WHOLE], tx_shapes[SHAPE_END_START], tx_shapes[SHAPE_END_WHOLE],
             tx_shapes[SHAPE_WHOLE_START]);
    if (tx_shapes[SHAPE_END_START] == 0 || tx_shapes[SHAPE_END_WHOLE] == 0 ||
        tx_shapes[SHAPE_WHOLE_START] == 0)
      fail("the queued writes formed no transmit beat of some two-TLP arrangement");
    case_end();
  endtask

  // ==========================================================================
  // Completion status on each lane
  // ==========================================================================

  task automatic status_read(int f, int lane, ebl_inject_e kind, bit crs, int index);
    ebl_axi_req req;
    inject_func = f;
    if (crs) tb_top.rc.crs_next = 1;
    else inject_next.push_back(kind);
    req = tb_top.dma.read(index % 64, base[f] + addr_t'(index % 200) * 4096, 0, f, PASID);
    tb_top.dma.wait_done(req);
    if (!all_resp(req, AXI_SLVERR))
      fail($sformatf("read answered with %s on lane %0d not SLVERR",
                     crs ? "CRS" : kind.name(), lane));
    if (inject_next.size() != 0 || tb_top.rc.crs_next != 0)
      fail($sformatf("%s on lane %0d was never answered", crs ? "CRS" : kind.name(), lane));
    inject_next.delete();
    tb_top.rc.crs_next = 0;
    inject_func = -1;
  endtask

  task automatic closure_cpl_lanes();
    int f;
    int index;

    case_begin("closure_cpl_lanes");
    f = funcs[funcs.size() - 1];
    foreach (funcs[i]) tables(funcs[i]);
    index = 0;
    for (int lane = 0; lane < SEGS; lane++) begin
      tb_top.ctl.rx_start_seg = lane;
      status_read(f, lane, INJ_CA, 0, index++);
      status_read(f, lane, INJ_UR, 0, index++);
      status_read(f, lane, INJ_NONE, 1, index++);
      status_read(f, lane, INJ_CA, 0, index++);
      status_read(f, lane, INJ_NONE, 1, index++);
    end
    wait_events("status completions");

    // completions of up to four segments that start in segment 1
    tb_top.ctl.rx_start_seg = 1;
    split_pct = 0;
    for (int i = 0; i < 60; i++) begin
      int g;
      g = funcs[i % funcs.size()];
      void'(tb_top.dma.read(100 + i % 64, base[g] + addr_t'(i) * 4096 + 64 * (i % 3), i % 8, g,
                            PASID));
    end
    tb_top.dma.wait_idle();
    split_pct = 50;
    tb_top.ctl.rx_start_seg = -1;
    $display("EBL_MEASURE rx_start_seg1 continued_in_seg1 %0d end_start %0d",
             rx_shapes[4'b00_00], rx_shapes[SHAPE_END_START]);
    if (rx_shapes[4'b00_00] == 0) fail("no receive beat continued a TLP through both segments");
    case_end();
  endtask

  // ==========================================================================
  // Faults: reserved PASID-entry bits and bus master enable
  // ==========================================================================

  localparam addr_t FAULT_VA = 64'h0000_2000_0000_0000;

  // a reserved bit in the PASID entry, low and high
  task automatic closure_fault_pasid_rsvd();
    int         f;
    addr_t      root;
    ebl_axi_req req;
    bit [31:0]  tail;

    case_begin("closure_fault_pasid_rsvd");
    f = funcs[funcs.size() - 1];
    tb_top.drv.setup_pasid_table(f, 16);
    tb_top.drv.fault_ring_setup(f, 16);
    root = tb_top.drv.add_pasid(f, 4);
    tb_top.drv.map_page(f, 4, FAULT_VA, base[f], PAGE_4K);
    tb_top.drv.set_pasid_entry(f, 4, root | 64'h1 | 64'h8);
    root = tb_top.drv.add_pasid(f, 5);
    tb_top.drv.map_page(f, 5, FAULT_VA, base[f], PAGE_4K);
    tb_top.drv.set_pasid_entry(f, 5, root | 64'h1 | (64'h1 << 60));
    tb_top.drv.sync(f);
    req = tb_top.dma.read(1, FAULT_VA, 0, f, 4);
    tb_top.dma.wait_done(req);
    req = tb_top.dma.write(2, FAULT_VA + 64'h100, 0, f, 5, -1, 7);
    tb_top.dma.wait_done(req);
    tb_top.idle(2000);
    if (faults_wanted[f].size() != 0)
      fail($sformatf("%0d PASID_RSVD fault records not written", faults_wanted[f].size()));
    tb_top.drv.reg_read(f, REG_FLT_TAIL, tail);
    if (tail != 2) fail($sformatf("FLT_TAIL %0d after two faults", tail));
    case_end();
  endtask

  // Bus master enable clears while a walk waits for its first table read,
  // so the walk needs its next read with the enable clear.
  task automatic closure_fault_bme();
    int         f;
    ebl_axi_req req;
    longint     reads_before;
    longint     begun;
    bit [31:0]  record;
    bit [31:0]  tail;
    longint     enable_seq;

    case_begin("closure_fault_bme");
    f = funcs[funcs.size() - 1];
    tb_top.drv.setup_pasid_table(f, 16);
    tb_top.drv.fault_ring_setup(f, 16);
    void'(tb_top.drv.add_pasid(f, PASID));
    tb_top.drv.map_page(f, PASID, FAULT_VA, base[f], PAGE_4K);
    tb_top.drv.sync(f);
    lenient_faults[f] = 1;
    tb_top.rc.hold_tables[f] = 1;
    reads_before = tb_top.rc.table_reads_func[f];
    req = tb_top.dma.read(3, FAULT_VA, 1, f, PASID);
    begun = cycle;
    while (tb_top.rc.table_reads_func[f] == reads_before && cycle - begun < 20000)
      @(posedge tb_top.clk);
    if (tb_top.rc.table_reads_func[f] == reads_before) fail("the walk sent no table read");
    req.may_error = 1;
    tb_top.ctl.set_bme(f, 0);
    tb_top.idle(20);
    tb_top.rc.hold_tables[f] = 0;
    tb_top.rc.release_held(10);
    tb_top.dma.wait_done(req);
    if (!all_resp(req, AXI_SLVERR)) fail("read whose walk met bus master enable clear not SLVERR");

    // The read may have met the enable clear at its queue head and been
    // answered without a record. A record, if any, waits for the enable and
    // carries BME. The walk itself ended with the BME fault, so no table read
    // of the function follows once the enable is set again.
    tb_top.idle(500);
    tb_top.drv.reg_read(f, REG_FLT_TAIL, tail);
    if (tail != 0) fail($sformatf("FLT_TAIL %0d with bus master enable clear, expected 0", tail));
    enable_seq = tx_seq;
    tb_top.ctl.set_bme(f, 1);
    tb_top.idle(3000);
    tb_top.drv.reg_read(f, REG_FLT_TAIL, tail);
    record = host.read32(tb_top.drv.flt_base[f]);
    note($sformatf("%0d fault records after bus master enable", tail));
    if (tail > 1 || (tail == 1 && record[3:0] != FLT_BME))
      fail($sformatf("FLT_TAIL %0d and record code %0d after bus master enable, expected at most one record of code %0d",
                     tail, record[3:0], FLT_BME));
    foreach (tx_log[i])
      if (tx_log[i].seq >= enable_seq && tx_log[i].is_mrd() && rid_func(tx_log[i].requester) == f &&
          tx_log[i].addr >= TABLE_BASE && tx_log[i].addr < TABLE_END)
        fail($sformatf("table read after the walk met bus master enable clear: %s",
                       tx_log[i].sprint()));
    tb_top.dma.wait_idle();
    tb_top.idle(2000);
    lenient_faults[f] = 0;
    case_end();
  endtask

  // ==========================================================================
  // Resets in mid-traffic
  // ==========================================================================

  // reads and writes of every function, spread over time by the host latency
  task automatic background(int count);
    for (int i = 0; i < count; i++) begin
      int f;
      f = funcs[i % funcs.size()];
      if (i % 2 == 0)
        void'(tb_top.dma.read(i % 64, base[f] + addr_t'(i % 64) * 4096, i % 8, f, PASID));
      else
        void'(tb_top.dma.write(64 + i % 64, base[f] + 64'h4_0000 + addr_t'(i % 128) * 1024,
                               i % 8, f, PASID, -1, i));
    end
  endtask

  // stops new requests of the functions and waits until none is on offer
  task automatic hold(int list[$]);
    foreach (list[i]) tb_top.dma.hold_func[list[i]] = 1'b1;
    for (int c = 0; c < 2000; c++) begin
      bit offered;
      offered = 0;
      foreach (list[i])
        if ((tb_top.dma.ar_cur != null && tb_top.dma.ar_cur.func == list[i]) ||
            (tb_top.dma.aw_cur != null && tb_top.dma.aw_cur.func == list[i]))
          offered = 1;
      if (!offered) break;
      @(posedge tb_top.clk);
    end
  endtask

  // new tables, the held requests let go, and one read that must pass
  task automatic resume(int list[$]);
    ebl_axi_req checks[$];
    foreach (list[i]) tables(list[i]);
    foreach (list[i]) tb_top.dma.hold_func[list[i]] = 1'b0;
    tb_top.dma.wait_idle();
    foreach (list[i]) checks.push_back(tb_top.dma.read(250, base[list[i]], 3, list[i], PASID));
    foreach (checks[i]) begin
      tb_top.dma.wait_done(checks[i], 4 * timeout_cycles);
      if (!all_resp(checks[i], AXI_OKAY))
        fail($sformatf("read of function %0d after the reset not OKAY", checks[i].func));
    end
  endtask

  task automatic closure_reset_flr_pf();
    longint took;

    case_begin("closure_reset_flr_pf");
    foreach (funcs[i]) tables(funcs[i]);
    allow_event(ERR_CPL_UNEXPECT);
    background(200);
    tb_top.idle(600);
    hold('{0});
    wait_beat("PF function reset");
    tb_top.drv.forget_function(0);
    tb_top.ctl.flr(0, took, 200000, 1);
    note($sformatf("PF function reset took %0d cycles", took));
    tb_top.idle(2000);
    resume('{0});
    case_end();
  endtask

  task automatic closure_reset_link();
    case_begin("closure_reset_link");
    foreach (funcs[i]) tables(funcs[i]);
    allow_event(ERR_CPL_UNEXPECT);
    background(200);
    tb_top.idle(600);
    hold(funcs);
    wait_beat("link down");
    tb_top.ctl.set_link(0);
    allow_errors(-1);
    tb_top.idle(200);
    foreach (funcs[i]) tb_top.drv.forget_function(funcs[i]);
    tb_top.ctl.set_link(1);
    tb_top.idle(2000);
    resume(funcs);
    case_end();
  endtask

  task automatic closure_reset_block();
    case_begin("closure_reset_block");
    foreach (funcs[i]) tables(funcs[i]);
    background(200);
    tb_top.idle(600);
    hold(funcs);
    wait_beat("block reset");
    tb_top.reset_in_traffic();
    foreach (tb_top.dma.ar_queue[i]) tb_top.dma.ar_queue[i].may_error = 1;
    foreach (tb_top.dma.aw_queue[i]) tb_top.dma.aw_queue[i].may_error = 1;
    tb_top.set_timeout(TIMEOUT);
    tb_top.wait_quarantine();
    foreach (funcs[i]) tb_top.drv.forget_function(funcs[i]);
    resume(funcs);
    case_end();
  endtask

  // ==========================================================================
  // Internal tag pool exhausted
  // ==========================================================================

  function automatic int pool_free();
    return int'(tb_top.dut.u_dma_req.u_tags.u_itags.free_count);
  endfunction

  // Two walks on each function of a group, each on a PASID of its own line,
  // with the host holding their table reads, then the group is reset so the
  // tags stay quarantined.
  task automatic pile_group(int first, int last, int round);
    for (int f = first; f <= last; f++) begin
      tb_top.drv.pasid_table[f] = 0;
      tb_top.drv.setup_pasid_table(f, 128);
      for (int i = 0; i < 2; i++) void'(tb_top.drv.add_pasid(f, 8 * (2 * round + i) + 1));
      tb_top.drv.sync(f);
      tb_top.rc.table_delay[f] = int'(3 * timeout_cycles / 2);
      for (int i = 0; i < 2; i++) begin
        ebl_axi_req req;
        req = tb_top.dma.read((4 * f + i) % 256, FAULT_VA + addr_t'(round) * 64'h40_0000 +
                              addr_t'(i) * 64'h20_0000, 0, f, 8 * (2 * round + i) + 1);
        req.may_error = 1;
      end
    end
    tb_top.idle(300);
    for (int f = first; f <= last; f++) begin
      allow_errors(f);
      tb_top.drv.forget_function(f);
    end
    for (int f = first; f <= last; f++)
      fork
        automatic int func = f;
        begin
          longint took;
          tb_top.ctl.flr(func, took);
        end
      join_none
    wait fork;
  endtask

  // Every function but one piles quarantined tags until the pool is empty.
  // The last function holds one tag on a held walk, and its second walk and
  // a command-ring read ask for a tag with none free. Both reads and the
  // commands must complete once the held read is let go.
  task automatic closure_pool_empty();
    int         observer;
    int         rounds;
    bit         empty;
    ebl_axi_req first_read;
    ebl_axi_req second_read;

    case_begin("closure_pool_empty");
    observer = tb_top.NF - 1;
    allow_event(ERR_CPL_UNEXPECT);
    allow_event(ERR_CPL_TIMEOUT);
    tb_top.drv.reg_write(0, REG_CPL_TIMEOUT, 32'h0000_8000);
    tb_top.drv.sync(0);

    // the observer holds one tag
    tb_top.drv.pasid_table[observer] = 0;
    tb_top.drv.setup_identity(observer, PASID, base[observer], WINDOW);
    tb_top.drv.map_page(observer, PASID, FAULT_VA, base[observer], PAGE_4K);
    tb_top.drv.map_page(observer, PASID, FAULT_VA + 64'h20_0000, base[observer] + 64'h1000,
                        PAGE_4K);
    tb_top.drv.cmd_ring_setup(observer, 64);
    tb_top.drv.sync(observer);
    tb_top.rc.hold_tables[observer] = 1;
    first_read = tb_top.dma.read(251, FAULT_VA, 0, observer, PASID);
    tb_top.idle(200);

    // the others fill the pool, four functions at a time
    empty  = 0;
    rounds = 0;
    for (int round = 0; round < 5 && !empty; round++) begin
      for (int first = 0; first < observer && !empty; first += 4) begin
        int last;
        last = first + 3 < observer - 1 ? first + 3 : observer - 1;
        pile_group(first, last, round);
        empty = pool_free() == 0;
      end
      rounds++;
    end
    note($sformatf("%0d internal tags free after %0d rounds", pool_free(), rounds));
    if (!empty) fail("the internal tag pool never ran empty");

    // a second walk of the observer asks while no tag is free
    second_read = tb_top.dma.read(252, FAULT_VA + 64'h20_0000, 0, observer, PASID);
    tb_top.drv.inv_pasid(observer, PASID + 1);
    tb_top.drv.cmd_wait(observer, 32'h0EE0_0001);
    tb_top.idle(500);
    tb_top.rc.hold_tables[observer] = 0;
    tb_top.rc.release_held(10);
    tb_top.dma.wait_done(first_read, 4 * timeout_cycles);
    tb_top.dma.wait_done(second_read, 4 * timeout_cycles);
    if (!all_resp(first_read, AXI_OKAY)) fail("held read of the observer not OKAY");
    if (!all_resp(second_read, AXI_OKAY)) fail("read of the observer with the pool empty not OKAY");
    begin
      longint took;
      tb_top.drv.wait_status_is(observer, 32'h0EE0_0001, took, 4 * timeout_cycles);
    end
    for (int f = 0; f < observer; f++) tb_top.rc.table_delay[f] = 0;
    tb_top.dma.wait_idle();
    case_end();
  endtask

  // ==========================================================================
  // Run one case
  // ==========================================================================

  initial begin
    case_select("closure_tx_pairs");
    tb_top.start(100, 300, TIMEOUT);
    funcs = '{0};
    if (tb_top.NF > 1) funcs.push_back(1);
    if (tb_top.NF > 2) funcs.push_back(2);
    foreach (funcs[i]) base[funcs[i]] = tb_top.drv.alloc_data(WINDOW);

    case (case_name)
      "closure_tx_pairs":         closure_tx_pairs();
      "closure_cpl_lanes":        closure_cpl_lanes();
      "closure_fault_pasid_rsvd": closure_fault_pasid_rsvd();
      "closure_fault_bme":        closure_fault_bme();
      "closure_reset_flr_pf":     closure_reset_flr_pf();
      "closure_reset_link":       closure_reset_link();
      "closure_reset_block":      closure_reset_block();
      "closure_pool_empty":       closure_pool_empty();
      default: fail($sformatf("no case %s", case_name));
    endcase
    tb_top.finish_test();
  end

endmodule
