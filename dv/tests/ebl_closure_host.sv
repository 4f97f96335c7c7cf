// ============================================================================
// ebl_closure_host.sv : host request corners of the MMIO target
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int WIN_BASE = 16'h2000;

  // PF global offsets, the base of each per-function range
  localparam int GLOBAL_RANGES[5] = '{int'(REG_DRR_WEIGHT), int'(REG_TAG_QUOTA),
                                      int'(REG_BLK_QUOTA), int'(REG_DESC_QUOTA),
                                      int'(REG_WLINE_QUOTA)};

  `include "ebl_closure_common.svh"

  // ==========================================================================
  // Request helpers
  // ==========================================================================

  function automatic ebl_tlp request(bit write, int f, int bar, int offset, int bytes);
    ebl_tlp tlp;
    tlp = tb_top.drv.host_request(write, f, bar, offset, bytes);
    if (write) for (int i = 0; i < tlp.len_dw(); i++) tlp.payload.push_back(GUARD | i);
    return tlp;
  endfunction

  function automatic int gpu_writes(int f);
    int count;
    count = 0;
    foreach (tb_top.gpu.write_log[i]) if (tb_top.gpu.write_log[i].func == f) count++;
    return count;
  endfunction

  // ==========================================================================
  // Unmapped offsets, BARs and functions
  // ==========================================================================

  task automatic closure_mmio_unmapped();
    int pf_holes[$];
    int vf_holes[$];
    int bars[$];
    int last;

    case_begin("closure_mmio_unmapped");
    pf_holes = '{'h004, 'h01C, 'h030, 'h044, 'h10C, 'h21C, 'h31C, 'h400, 'h80C, 'h8FC, 'hE00,
                 'hFFC, 'h1100, 'h17FC, 'h1808, 'h1FFC};
    if (tb_top.NF < MAX_FUNCS)
      foreach (GLOBAL_RANGES[i]) pf_holes.push_back(GLOBAL_RANGES[i] + 4 * tb_top.NF);
    vf_holes = '{'h004, 'h044, 'h10C, 'h800, 'h808, 'h900, 'hD00, 'h1100, 'h1808};

    // reads answered UR, writes dropped, both logged
    foreach (pf_holes[i]) begin
      read_expect(0, 0, pf_holes[i], 4, CPL_UR, "PF hole");
      drop_logged(request(1'b1, 0, 0, pf_holes[i], 4), ERR_UNMAPPED_WR);
    end
    foreach (vf_holes[i]) begin
      read_expect(func, 0, vf_holes[i], 4, CPL_UR, "VF hole");
      drop_logged(request(1'b1, func, 0, vf_holes[i], 4), ERR_UNMAPPED_WR);
    end
    wait_events("register holes");

    // other BARs and BAR2 past the doorbells
    bars = '{1, 3, 4, 5};
    foreach (bars[i]) begin
      read_expect(func, bars[i], 'h0, 4, CPL_UR, "other BAR");
      drop_logged(request(1'b1, func, bars[i], 'h0, 4), ERR_UNMAPPED_WR);
    end
    read_expect(func, 2, 'h040, 4, CPL_UR, "BAR2 doorbell 16");
    read_expect(func, 2, 'hFFC, 4, CPL_UR, "BAR2 end");
    drop_logged(request(1'b1, func, 2, 'hFFC, 4), ERR_UNMAPPED_WR);
    wait_events("other BARs");

    // a function above NUM_VFS: registers, error logger, table and pending bits
    if (tb_top.NF < MAX_FUNCS) begin
      int regs[$];
      last = MAX_FUNCS - 1;
      regs = '{int'(REG_ERR_STATUS), int'(REG_ERR_FIRST), int'(REG_ERR_LOST),
               int'(REG_MSIX_TABLE), int'(REG_MSIX_TABLE) + 12, int'(REG_MSIX_PBA),
               int'(REG_MSIX_PBA) + 4};
      foreach (regs[i]) begin
        read_expect(tb_top.NF, 0, regs[i], 4, CPL_UR, "function above NUM_VFS");
        read_expect(last, 0, regs[i], 4, CPL_UR, "function 63");
        drop_logged(request(1'b1, tb_top.NF, 0, regs[i], 4), ERR_UNMAPPED_WR);
      end
      read_expect(tb_top.NF, 0, WIN_BASE, 4, CPL_UR, "window of a function above NUM_VFS");
      drop_logged(request(1'b1, tb_top.NF, 2, 'h0, 4), ERR_UNMAPPED_WR);
      wait_events("function above NUM_VFS");
    end
    guard_check(func, "after the unmapped writes");
    guard_check(0, "after the unmapped writes");
    case_end();
  endtask

  // ==========================================================================
  // Access sizes, poisoned and empty writes
  // ==========================================================================

  task automatic closure_mmio_sizes();
    ebl_tlp tlp;
    int     window_writes;

    case_begin("closure_mmio_sizes");
    tb_top.drv.reg_write(func, int'(REG_MSIX_TABLE) + 8, KEEP);

    // reads larger than one aligned 8-byte word are answered CA
    read_expect(func, 0, REG_PASID_BASE_LO, 12, CPL_CA, "three-DW register read");
    read_expect(func, 0, REG_PASID_BASE_HI, 8, CPL_CA, "register read across a word");
    read_expect(func, 0, REG_MSIX_TABLE, 16, CPL_CA, "four-DW table read");
    read_expect(func, 0, int'(REG_MSIX_TABLE) + 4, 8, CPL_CA, "table read across a word");
    read_expect(func, 0, int'(REG_MSIX_PBA) + 4, 8, CPL_CA, "pending-bit read across a word");
    read_expect(func, 0, WIN_BASE, 12, CPL_CA, "three-DW window read");
    read_expect(func, 0, WIN_BASE + 4, 8, CPL_CA, "window read across a word");
    read_expect(func, 0, REG_PASID_BASE_LO, 8, CPL_SC, "aligned two-DW register read");
    wait_events("over-size reads");

    // writes of the same sizes are dropped and logged as CA_SENT
    window_writes = gpu_writes(func);
    drop_logged(request(1'b1, func, 0, REG_PASID_BASE_LO, 12), ERR_CA_SENT);
    drop_logged(request(1'b1, func, 0, REG_PASID_BASE_HI, 8), ERR_CA_SENT);
    drop_logged(request(1'b1, func, 0, int'(REG_MSIX_TABLE) + 4, 8), ERR_CA_SENT);
    drop_logged(request(1'b1, func, 0, WIN_BASE + 16'h10, 12), ERR_CA_SENT);
    drop_logged(request(1'b1, func, 0, WIN_BASE + 16'h1C, 8), ERR_CA_SENT);
    guard_check(func, "over-size writes");
    wait_events("over-size writes");
    tb_top.idle(200);
    if (gpu_writes(func) != window_writes)
      fail($sformatf("%0d over-size window writes reached the GPU", gpu_writes(func) - window_writes));

    // poisoned writes are dropped wherever they go
    tlp = request(1'b1, func, 0, WIN_BASE + 16'h20, 4);
    tlp.ep = 1'b1;
    drop_logged(tlp, ERR_POISONED_REQ);
    tlp = request(1'b1, func, 2, 4 * 5, 4);
    tlp.ep = 1'b1;
    drop_logged(tlp, ERR_POISONED_REQ);
    tlp = request(1'b1, func, 0, int'(REG_MSIX_TABLE) + 8, 4);
    tlp.ep = 1'b1;
    drop_logged(tlp, ERR_POISONED_REQ);
    tlp = request(1'b1, func, 0, REG_PASID_BASE_LO, 8);
    tlp.ep = 1'b1;
    drop_logged(tlp, ERR_POISONED_REQ);
    guard_check(func, "poisoned writes");
    wait_events("poisoned writes");
    tb_top.idle(200);
    if (gpu_writes(func) != window_writes)
      fail($sformatf("%0d poisoned writes reached the GPU", gpu_writes(func) - window_writes));
    read_value(func, 0, int'(REG_MSIX_TABLE) + 8, KEEP, "table data after a poisoned write");

    // a poisoned read is served
    tlp = request(1'b0, func, 0, REG_PASID_BASE_LO, 4);
    tlp.ep = 1'b1;
    begin
      ebl_tlp reply;
      tb_top.drv.send(tlp);
      tb_top.drv.wait_reply(tlp, reply);
      if (reply != null && (reply.status != CPL_SC || reply.payload.size() != 1 ||
                            reply.payload[0] != KEEP))
        fail($sformatf("poisoned register read answered %s", reply.sprint()));
    end

    // a write with no byte enabled changes nothing and is not logged
    tlp = request(1'b1, func, 0, REG_PASID_BASE_LO, 4);
    tlp.first_be = 4'h0;
    tb_top.drv.send(tlp);
    tlp = request(1'b1, func, 0, int'(REG_MSIX_TABLE) + 12, 4);
    tlp.first_be = 4'h0;
    tb_top.drv.send(tlp);
    guard_check(func, "write without byte enables");
    read_value(func, 0, int'(REG_MSIX_TABLE) + 12, 32'h0000_0001,
               "vector control after a write without byte enables");
    case_end();
  endtask

  // ==========================================================================
  // Doorbells
  // ==========================================================================

  function automatic int doorbells_seen(int f, int first, int index);
    int count;
    count = 0;
    for (int i = first; i < tb_top.gpu.write_log.size(); i++)
      if (tb_top.gpu.write_log[i].func == f &&
          tb_top.gpu.write_log[i].addr == MM_DOORBELL_BASE + 4 * index)
        count++;
    return count;
  endfunction

  function automatic bit [31:0] doorbell_value(int first, int f, int index);
    bit [31:0] value;
    value = 'x;
    for (int i = first; i < tb_top.gpu.write_log.size(); i++)
      if (tb_top.gpu.write_log[i].func == f &&
          tb_top.gpu.write_log[i].addr == MM_DOORBELL_BASE + 4 * index)
        value = index % 2 ? tb_top.gpu.write_log[i].data[63:32] : tb_top.gpu.write_log[i].data[31:0];
    return value;
  endfunction

  task automatic closure_mmio_doorbells();
    int first;
    int pair;

    case_begin("closure_mmio_doorbells");

    // a read returns zero, also after a write
    tb_top.drv.mmio_write(func, 2, 4 * 3, 32'hDB00_0003);
    tb_top.drv.sync(func);
    read_value(func, 2, 4 * 3, 32'h0, "doorbell read");
    read_value(func, 2, 4 * 15, 32'h0, "doorbell 15 read");

    // partial byte enables and doorbells past the last are dropped and logged
    tb_top.idle(200);
    first = tb_top.gpu.write_log.size();
    expect_event(func, ERR_UNMAPPED_WR);
    tb_top.drv.mmio_write(func, 2, 4 * 4, 32'hDB00_0004, 4'h3);
    expect_event(func, ERR_UNMAPPED_WR);
    tb_top.drv.mmio_write(func, 2, 4 * 5, 32'hDB00_0005, 4'h8);
    expect_event(func, ERR_UNMAPPED_WR);
    tb_top.drv.mmio_write(func, 2, 4 * DOORBELLS, 32'hDB00_0010);
    tb_top.drv.mmio_write(func, 2, 4 * 9, 32'hDB00_0009);
    tb_top.drv.sync(func);
    tb_top.idle(500);
    wait_events("dropped doorbells");
    if (doorbells_seen(func, first, 4) != 0 || doorbells_seen(func, first, 5) != 0)
      fail("a doorbell write with partial byte enables was forwarded");
    foreach (tb_top.gpu.write_log[i])
      if (i >= first && tb_top.gpu.write_log[i].addr >= MM_DOORBELL_BASE + 4 * DOORBELLS)
        fail($sformatf("write past the last doorbell forwarded to %h", tb_top.gpu.write_log[i].addr));
    if (doorbells_seen(func, first, 9) != 1 || doorbell_value(first, func, 9) != 32'hDB00_0009)
      fail("doorbell 9 not forwarded once with its value after the dropped writes");

    // A two-DW write is either two doorbell writes or dropped as unmapped,
    // because the size rule covers only registers and tables.
    first = tb_top.gpu.write_log.size();
    allow_event_of(func, ERR_UNMAPPED_WR);
    allow_event_of(func, ERR_CA_SENT);
    tb_top.drv.mmio_write64(func, 2, 4 * 6, 64'hDB00_0007_DB00_0006);
    tb_top.drv.sync(func);
    tb_top.idle(500);
    pair = doorbells_seen(func, first, 6) + doorbells_seen(func, first, 7);
    note($sformatf("two-DW doorbell write forwarded as %0d doorbells", pair));
    if (pair == 2) begin
      if (doorbell_value(first, func, 6) != 32'hDB00_0006 ||
          doorbell_value(first, func, 7) != 32'hDB00_0007)
        fail("two-DW doorbell write forwarded with the wrong values");
    end else if (pair != 0) begin
      fail("two-DW doorbell write forwarded only one of its doorbells");
    end else if (count_events(func, ERR_UNMAPPED_WR) + count_events(func, ERR_CA_SENT) <= 3) begin
      fail("two-DW doorbell write dropped without an event");
    end
    case_end();
  endtask

  // ==========================================================================
  // GPU window
  // ==========================================================================

  task automatic set_win_timeout(bit [31:0] value, bit [3:0] be = 4'hF);
    tb_top.drv.mmio_write(0, 0, REG_WIN_TIMEOUT, value, be);
    tb_top.drv.sync(0);
  endtask

  task automatic timed_read(int f, int offset, output int status, output longint took);
    bit [31:0] data;
    longint    begun;
    begun = cycle;
    tb_top.drv.mmio_read(f, 0, offset, data, status);
    took = cycle - begun;
  endtask

  task automatic closure_mmio_window();
    localparam int DEC  = WIN_BASE + 16'h0300;
    localparam int HANG = WIN_BASE + 16'h0400;
    int        status;
    int        results[5];
    longint    took;
    int        window_writes;

    case_begin("closure_mmio_window");

    // DECERR on a read answers CA, on a write nothing is logged
    tb_top.gpu.set_error(func, MM_ADDR_W'(DEC), AXI_DECERR);
    read_expect(func, 0, DEC, 4, CPL_CA, "window read answered DECERR");
    read_expect(func, 0, DEC, 8, CPL_CA, "two-DW window read answered DECERR");
    window_writes = gpu_writes(func);
    tb_top.drv.mmio_write(func, 0, DEC, 32'h0DEC_0001);
    tb_top.drv.sync(func);
    tb_top.idle(200);
    if (gpu_writes(func) != window_writes + 1) fail("window write to the DECERR register not issued");
    wait_events("DECERR");

    // WIN_TIMEOUT with one byte enabled keeps the other bytes
    set_win_timeout(32'hFFFF_30FF, 4'h2);
    read_value(0, 0, REG_WIN_TIMEOUT, WIN_TIMEOUT_RESET | 32'h0000_3000, "WIN_TIMEOUT byte 1");
    set_win_timeout(32'h0000_0005, 4'h1);
    read_value(0, 0, REG_WIN_TIMEOUT, WIN_TIMEOUT_RESET | 32'h0000_3000,
               "WIN_TIMEOUT bits 2:0 of byte 0");

    // a value below the minimum acts as the minimum
    set_win_timeout(32'h0000_0010);
    tb_top.gpu.set_read_hang(func, MM_ADDR_W'(HANG), 1);
    expect_event(func, ERR_CA_SENT);
    timed_read(func, HANG, status, took);
    note($sformatf("hung window read answered after %0d cycles, timeout below the minimum", took));
    if (status != CPL_CA) fail($sformatf("hung window read answered status %0d", status));
    if (took < WIN_TIMEOUT_MIN || took > WIN_TIMEOUT_MIN + 600)
      fail($sformatf("hung window read answered after %0d cycles, minimum timeout %0d", took,
                     WIN_TIMEOUT_MIN));
    wait_events("timeout below the minimum");

    // Five reads at once while both IDs hang: every read ends CA, at its
    // timeout, once both IDs are held, or at once with the own queue full.
    tb_top.gpu.set_read_hang(func, MM_ADDR_W'(HANG), 0);
    tb_top.gpu.release_hung(func, 10);
    tb_top.idle(300);
    for (int i = 0; i < 5; i++) tb_top.gpu.set_read_hang(func, MM_ADDR_W'(HANG + 8 * i), 1);
    for (int i = 0; i < 5; i++) expect_event(func, ERR_CA_SENT);
    for (int i = 0; i < 5; i++)
      fork
        automatic int index = i;
        begin
          longint spent;
          timed_read(func, HANG + 8 * index, results[index], spent);
        end
      join_none
    wait fork;
    foreach (results[i])
      if (results[i] != CPL_CA)
        fail($sformatf("read %0d of five with both IDs hanging answered status %0d", i, results[i]));
    wait_events("five hanging reads");

    // late answers are dropped and the IDs serve again
    for (int i = 0; i < 5; i++) tb_top.gpu.set_read_hang(func, MM_ADDR_W'(HANG + 8 * i), 0);
    tb_top.gpu.release_hung(func, 20);
    tb_top.idle(500);
    read_expect(func, 0, WIN_BASE, 4, CPL_SC, "window read after the late answers");
    set_win_timeout(WIN_TIMEOUT_RESET);
    case_end();
  endtask

  // ==========================================================================
  // Requests to a function in reset
  // ==========================================================================

  task automatic closure_mmio_flr();
    localparam addr_t WINDOW = 64'h10_0000;
    localparam int    PASID  = 1;
    addr_t     base;
    longint    took;
    int        statuses[3];
    int        window_writes;
    int        first;

    case_begin("closure_mmio_flr");
    base = tb_top.drv.alloc_data(WINDOW);
    tb_top.drv.setup_identity(func, PASID, base, WINDOW);
    tb_top.drv.msix_setup(func, 0);
    guard_set(func);

    // DMA reads with a slow host keep the reset busy retiring tags
    latency_min = 3000;
    latency_max = 4000;
    for (int i = 0; i < 48; i++)
      void'(tb_top.dma.read(i, base + addr_t'(i) * 4096, 7, func, PASID));
    tb_top.idle(600);
    allow_errors(func);
    allow_event(ERR_CPL_UNEXPECT);
    allow_event_of(func, ERR_UR_REQUEST);
    allow_event_of(func, ERR_UNMAPPED_WR);
    rx_gap_pct  = 0;
    rx_idle_pct = 0;
    window_writes = gpu_writes(func);
    first  = tb_top.gpu.write_log.size();

    fork
      begin
        tb_top.drv.forget_function(func);
        tb_top.ctl.flr(func, took);
      end
      begin
        while (!tb_top.flr_req[func]) @(posedge tb_top.clk);
        tb_top.drv.send(request(1'b1, func, 0, REG_PASID_BASE_LO, 4));
        tb_top.drv.send(request(1'b1, func, 0, int'(REG_MSIX_TABLE) + 8, 4));
        tb_top.drv.send(request(1'b1, func, 2, 4 * 2, 4));
        tb_top.drv.send(request(1'b1, func, 0, WIN_BASE + 16'h40, 4));
        fork
          begin
            bit [31:0] data;
            tb_top.drv.mmio_read(func, 0, REG_FUNC_ID, data, statuses[0]);
          end
          begin
            bit [31:0] data;
            tb_top.drv.mmio_read(func, 0, int'(REG_MSIX_PBA), data, statuses[1]);
          end
          begin
            bit [31:0] data;
            tb_top.drv.mmio_read(func, 0, WIN_BASE + 16'h48, data, statuses[2]);
          end
        join
      end
    join
    note($sformatf("function reset took %0d cycles", took));
    if (took < 100) fail($sformatf("function reset took %0d cycles, too short to catch requests", took));
    foreach (statuses[i])
      if (statuses[i] != CPL_UR)
        fail($sformatf("read %0d during the function reset answered status %0d, expected UR", i,
                       statuses[i]));

    // nothing written during the reset is seen afterwards
    rx_gap_pct  = 10;
    rx_idle_pct = 5;
    latency_min = 20;
    latency_max = 120;
    tb_top.dma.wait_idle();
    tb_top.idle(500);
    read_value(func, 0, REG_PASID_BASE_LO, 32'h0, "PASID_BASE_LO after the reset");
    read_value(func, 0, int'(REG_MSIX_TABLE) + 12, 32'h1, "vector 0 control after the reset");
    if (gpu_writes(func) != window_writes)
      fail($sformatf("%0d window writes or doorbells of the reset function reached the GPU",
                     gpu_writes(func) - window_writes));
    tb_top.idle(5000);
    case_end();
  endtask

  // ==========================================================================
  // Run one case
  // ==========================================================================

  initial begin
    start_case("closure_mmio_unmapped");
    case (case_name)
      "closure_mmio_unmapped":  closure_mmio_unmapped();
      "closure_mmio_sizes":     closure_mmio_sizes();
      "closure_mmio_doorbells": closure_mmio_doorbells();
      "closure_mmio_window":    closure_mmio_window();
      "closure_mmio_flr":       closure_mmio_flr();
      default: fail($sformatf("no case %s", case_name));
    endcase
    tb_top.finish_test();
  end

endmodule
