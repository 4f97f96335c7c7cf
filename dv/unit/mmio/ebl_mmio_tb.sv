// ============================================================================
// ebl_mmio_tb.sv : MMIO target hold limit of non-posted requests
// ============================================================================

module ebl_mmio_tb;
  import ebl_pkg::*;

  localparam int NF = 33;
  localparam int HOLD_LIMIT = 256;
  localparam int ROOM = 16;
  localparam int HDR_TAG = DW_W + 8;
  localparam int FUNC_F = 1;
  localparam int FUNC_G = 3;
  localparam int FUNC_H = 5;
  localparam int CROWD = 6;
  localparam int WIN_BASE = 'h8000;

  // The completion stage takes one completion every second cycle.
  localparam int ANSWER_GAP = 2;

  `include "ebl_mmio_harness.svh"

  // ==========================================================================
  // Register units
  // ==========================================================================

  // Every register unit answers one cycle after a request.
  `define EBL_REG_DEV(bus)                                      \
    assign bus.req_ready = 1'b1;                                \
    always @(posedge clk) begin                                 \
      bus.rsp_valid <= rst_n && bus.req_valid;                  \
      bus.rsp_rdata <= 32'h0;                                   \
      bus.rsp_err   <= 1'b0;                                    \
    end

  `EBL_REG_DEV(reg_err)
  `EBL_REG_DEV(reg_dma)
  `EBL_REG_DEV(reg_walk)
  `EBL_REG_DEV(reg_inval)
  `EBL_REG_DEV(reg_tx)
  `EBL_REG_DEV(reg_msix)

  // ==========================================================================
  // GPU side
  // ==========================================================================

  // AW and W are always taken. B responses return one a cycle while
  // b_open is set, and R responses four cycles after the AR.
  logic        b_open = 1'b0;
  int          aw_ids[$];
  int          ar_ids[$];
  int          ar_due[$];
  int          writes_issued = 0;
  int          reads_issued = 0;

  assign axi.awready = rst_n;
  assign axi.wready  = rst_n;
  assign axi.arready = rst_n;

  always @(posedge clk) begin
    axi.bvalid <= 1'b0;
    axi.rvalid <= 1'b0;
    axi.rlast  <= 1'b1;
    axi.bresp  <= '0;
    axi.rresp  <= '0;
    if (rst_n && axi.awvalid && axi.awready) begin
      aw_ids.push_back(int'(axi.awid));
      writes_issued++;
    end
    if (rst_n && axi.arvalid && axi.arready) begin
      ar_ids.push_back(int'(axi.arid));
      ar_due.push_back(cycle + 4);
      reads_issued++;
    end
    if (b_open && aw_ids.size() > 0) begin
      axi.bvalid <= 1'b1;
      axi.bid    <= MM_ID_W'(aw_ids.pop_front());
    end
    if (ar_ids.size() > 0 && ar_due[0] <= cycle) begin
      void'(ar_due.pop_front());
      axi.rvalid <= 1'b1;
      axi.rid    <= MM_ID_W'(ar_ids.pop_front());
      axi.rdata  <= 64'h1234_5678_9abc_def0;
    end
  end

  // ==========================================================================
  // Completions and events
  // ==========================================================================

  int answered_at[256];
  int answer_status[256];
  int ca_sent = 0;

  assign cpl.ready = 1'b1;

  initial begin
    foreach (answered_at[t]) answered_at[t] = -1;
  end

  always @(posedge clk) begin
    if (rst_n && cpl.valid && cpl.ready) begin
      int tag;
      tag = int'(cpl.hdr.tag[7:0]);
      if (answered_at[tag] >= 0) fail($sformatf("tag %0d answered twice", tag));
      answered_at[tag]   <= cycle;
      answer_status[tag] <= int'(cpl.hdr.status);
    end
    if (rst_n && err.valid && (err.code == ERR_CA_SENT)) ca_sent++;
  end

  // ==========================================================================
  // Host requests
  // ==========================================================================

  initial begin
    hreq.valid     = 1'b0;
    hreq.kind      = HREQ_MRD;
    hreq.hdr       = '0;
    hreq.raw_hdr   = '0;
    hreq.func      = '0;
    hreq.bar       = '0;
    hreq.data      = '0;
    hreq.region    = REGION_REG;
    hreq.offset    = '0;
    hreq.seen      = '0;
    hreq.seen_func = '0;
    hreq.gone      = '0;
    hreq.gone_func = '0;
  end

  // rx_np_ready is a registered copy of np_ready at the top.
  int np_low_from = -1;
  int np_low_longest = 0;

  always @(posedge clk) begin
    if (rst_n && !hreq.np_ready && np_low_from < 0) begin
      np_low_from <= cycle;
    end else if (rst_n && hreq.np_ready && np_low_from >= 0) begin
      if (cycle - np_low_from > np_low_longest) np_low_longest <= cycle - np_low_from;
      np_low_from <= -1;
    end
  end

  task automatic send(input ebl_hreq_kind_e kind, input ebl_region_e region, input int f,
                      input int offset, input int tag);
    if (kind == HREQ_MRD || kind == HREQ_NP_UR) begin
      while (!hreq.np_ready) @(negedge clk);
    end
    hreq.valid                        = 1'b1;
    hreq.kind                         = kind;
    hreq.region                       = region;
    hreq.func                         = FUNC_W'(f);
    hreq.offset                       = BAR0_W'(offset);
    hreq.hdr                          = '0;
    hreq.hdr.length                   = LEN_W'(1);
    hreq.hdr.first_be                 = 4'hf;
    hreq.raw_hdr                      = '0;
    hreq.raw_hdr[0+:LEN_W]            = LEN_W'(1);
    hreq.raw_hdr[HDR_TAG+:HDR_TAG_W]  = HDR_TAG_W'(tag);
    hreq.data                         = MM_DATA_W'(tag);
    @(posedge clk);
    while (!hreq.ready) @(posedge clk);
    @(negedge clk);
    hreq.valid = 1'b0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic logic marked(input int f);
    return u_dut.u_queue.np_mark[f];
  endfunction

  // ==========================================================================
  // Cases
  // ==========================================================================

  int start;
  int fill_done;

  initial begin
    wait_cycles(8);
    rst_n = 1'b1;
    wait_cycles(8);

    // Function G fills its room with unanswered window writes, then one
    // more write stays its oldest posted request.
    for (int i = 0; i <= ROOM; i++) send(HREQ_MWR, REGION_WINDOW, FUNC_G, WIN_BASE + 8 * i, i);
    wait_cycles(20);
    if (writes_issued != ROOM) fail($sformatf("%0d writes issued, %0d expected", writes_issued, ROOM));

    // Fewer than six stored: never marked, never answered
    for (int t = 0; t < CROWD - 1; t++) send(HREQ_MRD, REGION_WINDOW, FUNC_G, WIN_BASE, 100 + t);
    wait_cycles(4 * HOLD_LIMIT);
    for (int t = 0; t < CROWD - 1; t++) begin
      if (answered_at[100+t] >= 0) fail($sformatf("read %0d answered with five stored", t));
    end
    if (marked(FUNC_G)) fail("function marked with five requests stored");

    // The sixth read crowds the store. The mark follows HOLD_LIMIT cycles of
    // low np_ready and the held reads are answered CA one a cycle.
    start = cycle;
    send(HREQ_MRD, REGION_WINDOW, FUNC_G, WIN_BASE, 100 + CROWD - 1);
    fill_done = cycle;
    wait_cycles(HOLD_LIMIT - 8);
    if (marked(FUNC_G)) fail($sformatf("marked %0d cycles after the store crowded", cycle - start));
    for (int t = 0; t < CROWD; t++) begin
      if (answered_at[100+t] >= 0) fail($sformatf("read %0d answered before the limit", t));
    end

    // Function F's register read waits for np_ready and is answered in time.
    send(HREQ_MRD, REGION_REG, FUNC_F, int'(REG_FUNC_ID), 200);
    wait_cycles(40);
    if (!marked(FUNC_G)) fail("function not marked after the limit");
    for (int t = 0; t < CROWD; t++) begin
      if (answered_at[100+t] < 0) fail($sformatf("read %0d not answered after the mark", t));
      else if (answer_status[100+t] != int'(CPL_CA))
        fail($sformatf("read %0d answered status %0d", t, answer_status[100+t]));
    end
    // one register read of function F comes between them
    if (answered_at[100+CROWD-1] - answered_at[100] > ANSWER_GAP * CROWD)
      fail($sformatf("held reads answered over %0d cycles",
                     answered_at[100+CROWD-1] - answered_at[100]));
    if (answered_at[200] < 0 || answer_status[200] != int'(CPL_SC))
      fail("register read of function F not answered SC");
    if (np_low_longest > HOLD_LIMIT + ANSWER_GAP)
      fail($sformatf("np_ready low for %0d cycles", np_low_longest));
    if (ca_sent != CROWD) fail($sformatf("%0d CA_SENT events, %0d expected", ca_sent, CROWD));
    if (reads_issued != 0) fail("an answered read was performed");
    $display("np_ready low for %0d cycles, held reads answered from %0d to %0d after crowding",
             np_low_longest, answered_at[100] - fill_done, answered_at[100+CROWD-1] - fill_done);

    // The mark stays while the write waits, so a later read is answered at once.
    start = cycle;
    send(HREQ_MRD, REGION_WINDOW, FUNC_G, WIN_BASE, 110);
    wait_cycles(12);
    if (answered_at[110] < 0 || answered_at[110] - start > 8)
      fail("read of a marked function not answered at once");

    // Function H's read is never answered by the rule.
    send(HREQ_MRD, REGION_REG, FUNC_H, int'(REG_FUNC_ID), 210);
    wait_cycles(12);
    if (answered_at[210] < 0 || answer_status[210] != int'(CPL_SC))
      fail("register read of function H not answered SC");

    // The B responses arrive, the write leaves, and a read of G leaves the
    // normal way and clears the mark.
    b_open = 1'b1;
    wait_cycles(60);
    if (writes_issued != ROOM + 1) fail("the waiting write was not issued after the B responses");
    if (!marked(FUNC_G)) fail("mark cleared before a request left the normal way");
    send(HREQ_MRD, REGION_WINDOW, FUNC_G, WIN_BASE, 120);
    wait_cycles(40);
    if (marked(FUNC_G)) fail("mark kept after a request left the normal way");
    if (answered_at[120] < 0 || answer_status[120] != int'(CPL_SC))
      fail("window read after the release not answered SC");
    if (reads_issued != 1) fail($sformatf("%0d window reads performed, 1 expected", reads_issued));

    // A function reset clears the mark.
    b_open = 1'b0;
    aw_ids.delete();
    for (int i = 0; i <= ROOM; i++) send(HREQ_MWR, REGION_WINDOW, FUNC_G, WIN_BASE + 8 * i, i);
    for (int t = 0; t < CROWD; t++) send(HREQ_MRD, REGION_WINDOW, FUNC_G, WIN_BASE, 130 + t);
    wait_cycles(HOLD_LIMIT + 40);
    if (!marked(FUNC_G)) fail("function not marked the second time");
    for (int t = 0; t < CROWD; t++) begin
      if (answered_at[130+t] < 0) fail($sformatf("read %0d not answered the second time", t));
    end
    func.quiesce[FUNC_G] = 1'b1;
    wait_cycles(2);
    if (marked(FUNC_G)) fail("mark kept through the function reset");
    b_open = 1'b1;
    wait_cycles(200);
    func.quiesce[FUNC_G] = 1'b0;
    wait_cycles(20);

    if (errors == 0) $display("EBL_TEST_PASS");
    $finish;
  end

  initial begin
    repeat (20000) @(posedge clk);
    $display("EBL_TEST_FAIL watchdog");
    $error("watchdog");
    $finish;
  end

endmodule
