// ============================================================================
// ebl_mmio_reg_tb.sv : MMIO target register writes at one a cycle
// ============================================================================

module ebl_mmio_reg_tb;
  import ebl_pkg::*;

  localparam int NF = 33;
  localparam int HDR_TAG = DW_W + 8;
  localparam int FUNC_F = 2;
  localparam int FUNC_G = 4;
  localparam int FLOOD = 64;
  localparam int SLACK = 4;

  // offsets of the unit models
  localparam int ERR_HOLE = 'h03C;
  localparam int UNMAPPED = 'h500;
  localparam int MSIX_CTRL = int'(REG_MSIX_TABLE) + 'hC;

  `include "ebl_mmio_harness.svh"

  // ==========================================================================
  // Register units
  // ==========================================================================

  // The ring unit lowers req_ready every second cycle.
  ebl_reg_unit_model u_err_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (reg_err)
  );

  ebl_reg_unit_model u_dma_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (reg_dma)
  );

  ebl_reg_unit_model u_walk_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (reg_walk)
  );

  ebl_reg_unit_model #(
      .GAP(1'b1)
  ) u_inval_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (reg_inval)
  );

  ebl_reg_unit_model u_tx_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (reg_tx)
  );

  ebl_reg_unit_model #(
      .READ_LATENCY(6)
  ) u_msix_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (reg_msix)
  );

  // ==========================================================================
  // GPU side
  // ==========================================================================

  assign axi.awready = rst_n;
  assign axi.wready  = rst_n;
  assign axi.arready = rst_n;

  initial begin
    axi.bvalid = 1'b0;
    axi.rvalid = 1'b0;
    axi.rlast  = 1'b1;
    axi.bresp  = '0;
    axi.rresp  = '0;
  end

  // ==========================================================================
  // Completions and events
  // ==========================================================================

  int          answered_at[256];
  logic [31:0] answer_data[256];
  int          answer_status[256];
  int          event_tag[$];
  int          event_func[$];

  assign cpl.ready = 1'b1;

  initial begin
    foreach (answered_at[t]) answered_at[t] = -1;
  end

  always @(posedge clk) begin
    if (rst_n && cpl.valid && cpl.ready) begin
      int tag;
      tag = int'(cpl.hdr.tag[7:0]);
      answered_at[tag]   <= cycle;
      answer_status[tag] <= int'(cpl.hdr.status);
      answer_data[tag]   <= cpl.data[31:0];
    end
    if (rst_n && err.valid && (err.code == ERR_UNMAPPED_WR)) begin
      event_tag.push_back(int'(err.hdr[HDR_TAG+:HDR_TAG_W]));
      event_func.push_back(int'(err.func));
    end
  end

  // ==========================================================================
  // Host requests
  // ==========================================================================

  // Requests wait in a queue and one is offered in every cycle.
  typedef struct {
    ebl_hreq_kind_e kind;
    int             func;
    int             offset;
    int             length;
    longint         data;
    int             tag;
  } host_req_t;

  host_req_t pending[$];
  int        sent = 0;
  int        ready_low = 0;

  initial begin
    hreq.valid     = 1'b0;
    hreq.kind      = HREQ_MWR;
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

  always @(posedge clk) begin
    if (rst_n && hreq.valid && !hreq.ready) ready_low++;
    if (rst_n && hreq.valid && hreq.ready) begin
      void'(pending.pop_front());
      sent++;
    end
    if (rst_n && pending.size() > 0) begin
      host_req_t r;
      r = pending[0];
      hreq.valid                       <= 1'b1;
      hreq.kind                        <= r.kind;
      hreq.func                        <= FUNC_W'(r.func);
      hreq.offset                      <= BAR0_W'(r.offset);
      hreq.hdr                         <= '0;
      hreq.hdr.length                  <= LEN_W'(r.length);
      hreq.hdr.first_be                <= 4'hf;
      hreq.hdr.last_be                 <= (r.length > 1) ? 4'hf : 4'h0;
      hreq.raw_hdr                     <= '0;
      hreq.raw_hdr[0+:LEN_W]           <= LEN_W'(r.length);
      hreq.raw_hdr[HDR_TAG+:HDR_TAG_W] <= HDR_TAG_W'(r.tag);
      hreq.data                        <= MM_DATA_W'(r.data);
    end else begin
      hreq.valid <= 1'b0;
    end
  end

  function automatic void post(input int f, input int offset, input int length, input longint data,
                               input int tag);
    host_req_t r;
    r.kind   = HREQ_MWR;
    r.func   = f;
    r.offset = offset;
    r.length = length;
    r.data   = data;
    r.tag    = tag;
    pending.push_back(r);
  endfunction

  function automatic void read(input int f, input int offset, input int tag);
    host_req_t r;
    r.kind   = HREQ_MRD;
    r.func   = f;
    r.offset = offset;
    r.length = 1;
    r.data   = 0;
    r.tag    = tag;
    pending.push_back(r);
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain();
    while (pending.size() > 0) @(negedge clk);
    wait_cycles(60);
  endtask

  // The writes of one unit were taken in the order sent, at one a cycle or
  // one every second cycle for a unit that lowers req_ready so.
  task automatic check_flood(input string name, input int writes, input int first_cycle,
                             input int last_cycle, input int seen, input int step);
    if (seen != writes) fail($sformatf("%s: %0d writes taken, %0d sent", name, seen, writes));
    if (last_cycle - first_cycle > step * (writes - 1) + SLACK)
      fail($sformatf("%s: %0d writes taken over %0d cycles", name, seen,
                     last_cycle - first_cycle + 1));
    $display("%s: %0d writes taken over %0d cycles", name, seen, last_cycle - first_cycle + 1);
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  initial begin
    wait_cycles(8);
    rst_n = 1'b1;
    wait_cycles(8);

    // One register of one unit, back to back
    for (int i = 0; i < FLOOD; i++) post(FUNC_F, int'(REG_ERR_STATUS), 1, i, i);
    drain();
    check_flood("error log", FLOOD, u_err_unit.first_write, u_err_unit.last_write,
                u_err_unit.writes, 1);
    for (int i = 0; i < u_err_unit.writes; i++) begin
      if (u_err_unit.write_data[i] != i) fail($sformatf("write %0d taken out of order", i));
    end
    if (event_tag.size() != 0) fail("event for a write to a named register");
    if (ready_low > SLACK) fail($sformatf("hreq.ready low for %0d cycles", ready_low));

    for (int i = 0; i < FLOOD; i++) post(FUNC_F, MSIX_CTRL, 1, 0, i);
    drain();
    check_flood("MSI-X", FLOOD, u_msix_unit.first_write, u_msix_unit.last_write,
                u_msix_unit.writes, 1);

    for (int i = 0; i < FLOOD; i++) post(FUNC_G, int'(REG_FLT_HEAD), 1, 0, i);
    drain();
    check_flood("ring unit", FLOOD, u_inval_unit.first_write, u_inval_unit.last_write,
                u_inval_unit.writes, 2);

    // Both DWs of 64-bit writes, one after the other
    for (int i = 0; i < FLOOD / 2; i++) post(FUNC_F, int'(REG_PASID_BASE_LO), 2, i, i);
    drain();
    check_flood("walker", FLOOD, u_walk_unit.first_write, u_walk_unit.last_write,
                u_walk_unit.writes, 1);
    for (int i = 0; i < u_walk_unit.writes; i++) begin
      if (u_walk_unit.write_addr[i] != int'(REG_PASID_BASE_LO) + 4 * (i % 2))
        fail($sformatf("DW %0d of the 64-bit writes at 0x%0h", i, u_walk_unit.write_addr[i]));
    end

    // Errors of the unit and of the decode, one event a write in order
    u_err_unit.clear();
    ready_low = 0;
    event_tag.delete();
    event_func.delete();
    for (int i = 0; i < FLOOD; i++) begin
      case (i % 4)
        0: post(FUNC_F, int'(REG_ERR_STATUS), 1, 0, i);
        1: post(FUNC_F, ERR_HOLE, 1, 0, i);
        2: post(FUNC_G, UNMAPPED, 1, 0, i);
        default: post(FUNC_G, ERR_HOLE - 4, 2, 0, i);
      endcase
    end
    drain();
    // Functions are picked in turn, so the order is kept within each.
    if (event_tag.size() != 3 * FLOOD / 4)
      fail($sformatf("%0d events, %0d expected", event_tag.size(), 3 * FLOOD / 4));
    begin
      int next_f;
      int next_g;
      next_f = 1;
      next_g = 2;
      for (int e = 0; e < event_tag.size(); e++) begin
        if (event_func[e] == FUNC_F) begin
          if (event_tag[e] != next_f)
            fail($sformatf("event %0d names write %0d, %0d expected", e, event_tag[e], next_f));
          next_f = event_tag[e] + 4;
        end else if (event_func[e] == FUNC_G) begin
          if (event_tag[e] != next_g)
            fail($sformatf("event %0d names write %0d, %0d expected", e, event_tag[e], next_g));
          next_g = event_tag[e] + ((event_tag[e] % 4 == 2) ? 1 : 3);
        end else begin
          fail($sformatf("event %0d names function %0d", e, event_func[e]));
        end
      end
    end
    if (u_err_unit.writes != FLOOD)
      fail($sformatf("%0d DWs taken by the error log", u_err_unit.writes));

    // A read behind writes of its unit returns the last write.
    for (int i = 0; i < 8; i++) post(FUNC_F, int'(REG_FLT_HEAD), 1, 'h100 + i, 200 + i);
    read(FUNC_F, int'(REG_FLT_HEAD), 10);
    for (int i = 0; i < 8; i++) post(FUNC_F, MSIX_CTRL, 1, 'h200 + i, 210 + i);
    read(FUNC_F, MSIX_CTRL, 11);
    read(FUNC_F, int'(REG_FLT_HEAD), 12);
    drain();
    if (answered_at[10] < 0 || answer_data[10] != 'h107)
      fail($sformatf("ring unit read returned 0x%0h", answer_data[10]));
    if (answered_at[11] < 0 || answer_data[11] != 'h207)
      fail($sformatf("MSI-X read returned 0x%0h", answer_data[11]));
    if (answered_at[12] < 0 || answer_data[12] != 'h107)
      fail($sformatf("second ring unit read returned 0x%0h", answer_data[12]));

    // Every write of a function taken before its reset is acknowledged
    // has been taken by its unit.
    u_msix_unit.clear();
    for (int i = 0; i < FLOOD; i++) post(FUNC_G, MSIX_CTRL, 1, i, i);
    wait_cycles(20);
    func.quiesce[FUNC_G] = 1'b1;
    while (!flr_ack[FUNC_G]) @(negedge clk);
    begin
      int taken;
      taken = u_msix_unit.writes;
      wait_cycles(40);
      if (u_msix_unit.writes != taken)
        fail($sformatf("%0d writes taken after the reset", u_msix_unit.writes - taken));
      $display("function reset: %0d of %0d writes taken before it", taken, FLOOD);
    end
    func.quiesce[FUNC_G] = 1'b0;
    drain();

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
