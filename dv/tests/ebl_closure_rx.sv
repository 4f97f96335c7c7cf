// ============================================================================
// ebl_closure_rx.sv : received request types, MSI-X table and lost events
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam logic [4:0] TYPE_FETCH_ADD = 5'b01100;
  localparam logic [4:0] TYPE_SWAP      = 5'b01101;
  localparam logic [4:0] TYPE_CAS       = 5'b01110;

  `include "ebl_closure_common.svh"

  // ==========================================================================
  // Requests answered UR
  // ==========================================================================

  // a non-posted request other than a memory read, answered UR
  task automatic expect_ur_other(ebl_tlp tlp, string what, bit either_count = 0);
    ebl_tlp         reply;
    bit [RID_W-1:0] completer;
    bit             count_ok;
    completer = func_rid(logged_func(tlp.func));
    expect_event(logged_func(tlp.func), ERR_UR_REQUEST);
    tb_top.drv.send(tlp);
    tb_top.drv.wait_reply(tlp, reply);
    if (reply == null) return;
    count_ok = reply.bc_bytes() == 4 && reply.lower_addr == 0;

    // a locked read may also be answered as a memory read
    if (either_count)
      count_ok |= reply.bc_bytes() == tlp.req_bytes() && reply.lower_addr == tlp.first_byte() % 128;
    if (reply.status != CPL_UR || reply.has_data() || !count_ok || reply.completer != completer ||
        reply.tag != tlp.tag || reply.requester != tlp.requester || reply.tc != tlp.tc ||
        reply.attr != tlp.attr)
      fail($sformatf("%s answered %s", what, reply.sprint()));
  endtask

  // ==========================================================================
  // Request types the block does not serve
  // ==========================================================================

  function automatic ebl_tlp typed(bit write, logic [4:0] kind, int offset, int words);
    ebl_tlp tlp;
    tlp = tb_top.drv.host_request(write, func, 0, offset, 4 * words);
    tlp.pkt_type = kind;
    if (write) for (int i = 0; i < words; i++) tlp.payload.push_back(GUARD | i);
    return tlp;
  endfunction

  function automatic ebl_tlp message(logic [4:0] kind, bit [7:0] code, int words);
    ebl_tlp tlp;
    tlp = host_message(func, kind, code, words);
    for (int i = 0; i < words; i++) tlp.payload.push_back(GUARD | i);
    return tlp;
  endfunction

  // an AtomicOp of words DWs on a 16-byte aligned register address
  function automatic ebl_tlp atomic(logic [4:0] kind, int words, bit wide = 0);
    ebl_tlp tlp;
    tlp = typed(1'b1, kind, REG_PASID_BASE_LO, words);
    if (wide) tlp.fmt = FMT_4DW_DATA;
    return tlp;
  endfunction

  task automatic closure_rx_types();
    ebl_tlp tlp;
    int     errors;
    int     seen;

    case_begin("closure_rx_types");
    guard_set(func);

    // locked read, I/O and configuration requests are answered UR
    tlp = typed(1'b0, TYPE_MEM_LK, REG_PASID_BASE_LO, 1);
    expect_ur_other(tlp, "locked memory read", 1);
    tlp = typed(1'b0, TYPE_IO, 16'h0010, 1);
    expect_ur_other(tlp, "I/O read");
    tlp = typed(1'b1, TYPE_IO, 16'h0010, 1);
    expect_ur_other(tlp, "I/O write");
    for (int k = 0; k < 2; k++) begin
      logic [4:0] kind;
      kind = k == 0 ? TYPE_CFG0 : TYPE_CFG1;
      tlp = typed(1'b0, kind, 16'h0040, 1);
      expect_ur_other(tlp, $sformatf("configuration type %0d read", k));
      tlp = typed(1'b1, kind, 16'h0040, 1);
      expect_ur_other(tlp, $sformatf("configuration type %0d write", k));
    end

    // AtomicOps of legal operand sizes are answered UR
    expect_ur_other(atomic(TYPE_FETCH_ADD, 1), "FetchAdd of 4 bytes");
    expect_ur_other(atomic(TYPE_FETCH_ADD, 2), "FetchAdd of 8 bytes");
    expect_ur_other(atomic(TYPE_SWAP, 1), "Swap of 4 bytes");
    expect_ur_other(atomic(TYPE_SWAP, 2), "Swap of 8 bytes");
    expect_ur_other(atomic(TYPE_CAS, 2), "CAS of 4-byte operands");
    expect_ur_other(atomic(TYPE_CAS, 4), "CAS of 8-byte operands");
    wait_events("unsupported requests");

    // illegal operand sizes and a 4-DW header below 4 GB are malformed
    drop_logged(atomic(TYPE_FETCH_ADD, 3), ERR_MALFORMED);
    drop_logged(atomic(TYPE_SWAP, 4), ERR_MALFORMED);
    drop_logged(atomic(TYPE_CAS, 1), ERR_MALFORMED);
    drop_logged(atomic(TYPE_CAS, 3), ERR_MALFORMED);
    drop_logged(atomic(TYPE_FETCH_ADD, 1, 1), ERR_MALFORMED);
    tb_top.drv.sync(func);
    wait_events("malformed AtomicOps");

    // messages: vendor type 1 dropped quietly, the others logged
    errors = error_count;
    tb_top.drv.send(message(TYPE_MSG_LOCAL, MSG_VENDOR1, 1));
    drop_logged(message(TYPE_MSG_LOCAL, MSG_VENDOR0, 1), ERR_UR_REQUEST);
    drop_logged(message(TYPE_MSG_LOCAL, MSG_VENDOR0, 2), ERR_UR_REQUEST);
    drop_logged(message(TYPE_MSG_BROADCAST, MSG_PME_TURN_OFF, 0), ERR_UR_REQUEST);
    tb_top.drv.sync(func);
    wait_events("messages");
    guard_check(func, "after the messages");

    // A locked completion is dropped and logged as unexpected or malformed
    // against the function of its requester ID.
    begin
      ebl_tlp cpl;
      cpl = new();
      cpl.fmt        = FMT_3DW_NODATA;
      cpl.pkt_type   = TYPE_CPL;
      cpl.status     = CPL_UR;
      cpl.requester  = func_rid(func);
      cpl.tag        = 10'(tb_top.NUM_TAGS + 3);
      cpl.byte_count = 12'd4;
      cpl.func       = func;
      cpl.raw_hdr    = cpl.pack();
      cpl.raw_hdr[28:24] = TYPE_CPL_LK;
      cpl.use_raw    = 1'b1;
      allow_event_of(func, ERR_CPL_UNEXPECT);
      allow_event_of(func, ERR_MALFORMED);
      seen = count_events(func, ERR_CPL_UNEXPECT) + count_events(func, ERR_MALFORMED);
      tb_top.drv.send(cpl);
      tb_top.drv.sync(func);
      tb_top.idle(300);
      if (count_events(func, ERR_CPL_UNEXPECT) + count_events(func, ERR_MALFORMED) != seen + 1)
        fail("locked completion not logged once");
    end
    guard_check(func, "after every unsupported type");
    case_end();
  endtask

  // ==========================================================================
  // MSI-X table and pending bits through MMIO
  // ==========================================================================

  task automatic closure_msix();
    localparam addr_t WINDOW = 64'h4_0000;
    localparam int    PASID  = 2;
    int               vectors[3] = '{0, 6, 15};
    bit [VECTORS-1:0] pending;
    int               baseline;
    addr_t            base;

    case_begin("closure_msix");

    // every DW of a vector, one DW and two DWs at a time
    foreach (vectors[i]) begin
      int at;
      at = int'(REG_MSIX_TABLE) + 16 * vectors[i];
      tb_top.drv.reg_write(func, at, 32'hFEE0_0133);
      tb_top.drv.reg_write(func, at + 4, 32'h0000_0012 + vectors[i]);
      tb_top.drv.reg_write(func, at + 8, 32'h5A00_0000 + vectors[i]);
      tb_top.drv.reg_write(func, at + 12, 32'hFFFF_FFFE);
      read_value(func, 0, at, 32'hFEE0_0130, "message address low");
      read_value(func, 0, at + 4, 32'h0000_0012 + vectors[i], "message address high");
      read_value(func, 0, at + 8, 32'h5A00_0000 + vectors[i], "message data");
      read_value(func, 0, at + 12, 32'h0000_0000, "vector control");
      tb_top.drv.mmio_write64(func, 0, at + 8, 64'h0000_0001_A500_0000);
      tb_top.drv.sync(func);
      read_value(func, 0, at + 8, 32'hA500_0000, "message data after a two-DW write");
      read_value(func, 0, at + 12, 32'h0000_0001, "vector control after a two-DW write");
      read_expect(func, 0, at, 8, CPL_SC, "two-DW table read");
      if (tb_top.drv.last_reply == null || tb_top.drv.last_reply.payload.size() != 2 ||
          tb_top.drv.last_reply.payload[1] != 32'h0000_0012 + vectors[i])
        fail("two-DW table read without the address high DW");
    end

    // the second DW of the pending bits reads zero
    read_value(func, 0, int'(REG_MSIX_PBA) + 4, 32'h0, "pending bits DW 1");
    read_expect(func, 0, REG_MSIX_PBA, 8, CPL_SC, "two-DW pending-bit read");

    // two vectors of one function held by bus master enable, then both sent
    for (int v = 1; v < 5; v++) tb_top.drv.msix_setup(func, v);
    tb_top.drv.sync(func);
    baseline = tb_top.rc.msix_log.size();
    tb_top.ctl.set_bme(func, 0);
    tb_top.idle(20);
    tb_top.irq.raise(func, 1);
    tb_top.irq.raise(func, 2);
    tb_top.irq.raise(func, 1);
    tb_top.irq.wait_sent();
    tb_top.idle(1000);
    if (tb_top.rc.msix_log.size() != baseline) fail("MSI-X sent with bus master enable clear");
    tb_top.drv.msix_pending(func, pending);
    if (pending[2:1] != 2'b11) fail($sformatf("pending bits %h, expected vectors 1 and 2", pending));
    tb_top.ctl.set_bme(func, 1);
    wait_msi(baseline + 2, "vectors 1 and 2 after bus master enable");

    // two vectors raised behind DMA writes of the function
    base = tb_top.drv.alloc_data(WINDOW);
    tb_top.drv.setup_identity(func, PASID, base, WINDOW);
    baseline = tb_top.rc.msix_log.size();
    for (int i = 0; i < 16; i++)
      void'(tb_top.dma.write(i, base + addr_t'(i) * 4096, 15, func, PASID, -1, i));
    tb_top.idle(30);
    tb_top.irq.raise(func, 3);
    tb_top.irq.raise(func, 4);
    tb_top.irq.raise(func, 3);
    tb_top.irq.wait_sent();
    wait_msi(baseline + 2, "vectors 3 and 4 behind writes");
    tb_top.dma.wait_idle();
    case_end();
  endtask

  task automatic wait_msi(int count, string what);
    longint start;
    start = cycle;
    while (tb_top.rc.msix_log.size() < count) begin
      @(posedge tb_top.clk);
      if (cycle - start > 20000) begin
        fail($sformatf("no MSI-X message (%s)", what));
        return;
      end
    end
  endtask

  // ==========================================================================
  // Lost events
  // ==========================================================================

  task automatic closure_err_lost();
    bit [31:0] data;

    case_begin("closure_err_lost");

    // events of the target that find their queue full set ERR_LOST
    err_ready_pct = 0;
    tb_top.idle(10);
    allow_event_of(func, ERR_UNMAPPED_WR);
    for (int i = 0; i < 8; i++) tb_top.drv.mmio_write(func, 0, 'h400 + 4 * i, GUARD);
    tb_top.drv.sync(func);
    tb_top.idle(50);
    read_value(func, 0, REG_ERR_LOST, 32'h1, "ERR_LOST with the queue full");
    tb_top.drv.reg_read(func, REG_ERR_STATUS, data);
    if (!data[ERR_UNMAPPED_WR]) fail($sformatf("ERR_STATUS %h without UNMAPPED_WR", data));

    // only byte 0 with bit 0 set clears it
    tb_top.drv.mmio_write(func, 0, REG_ERR_LOST, 32'hFFFF_FFFF, 4'hE);
    tb_top.drv.mmio_write(func, 0, REG_ERR_LOST, 32'h0000_0000, 4'h1);
    tb_top.drv.mmio_write(func, 0, REG_ERR_LOST, 32'h0000_0001, 4'h2);
    read_value(func, 0, REG_ERR_LOST, 32'h1, "ERR_LOST after writes that miss bit 0");
    tb_top.drv.mmio_write(func, 0, REG_ERR_LOST, 32'h0000_0001, 4'h1);
    read_value(func, 0, REG_ERR_LOST, 32'h0, "ERR_LOST after its W1C");

    // status and first error of the function clear as well
    tb_top.drv.mmio_write(func, 0, REG_ERR_STATUS, 32'h0000_1FFE, 4'h3);
    read_value(func, 0, REG_ERR_STATUS, 32'h0, "ERR_STATUS after its W1C");
    tb_top.drv.reg_read(func, REG_ERR_FIRST, data);
    if (data[31]) fail($sformatf("ERR_FIRST %h still valid after the status cleared", data));
    err_ready_pct = 70;
    tb_top.idle(200);
    case_end();
  endtask

  // ==========================================================================
  // Run one case
  // ==========================================================================

  initial begin
    start_case("closure_rx_types");
    case (case_name)
      "closure_rx_types": closure_rx_types();
      "closure_msix":     closure_msix();
      "closure_err_lost": closure_err_lost();
      default: fail($sformatf("no case %s", case_name));
    endcase
    tb_top.finish_test();
  end

endmodule
