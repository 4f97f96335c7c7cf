// ============================================================================
// ebl_closure_bme.sv : bus master fault reported as a fault record
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam bit [31:0] TIMEOUT       = 32'h0001_0000;
  localparam int        PASID         = 1;
  localparam addr_t     WINDOW        = 64'h10_0000;
  localparam addr_t     FAULT_VA      = 64'h0000_2000_0000_0000;
  localparam int        FLT_VECTOR    = 3;

  // one 4 KB read fills the smallest block quota
  localparam int        BLK_QUOTA_MIN = 64;
  localparam int        QUEUED_READS  = 60;

  // host latency of the read that holds the block quota
  localparam int        HOLD_LATENCY  = 8000;

  // cycles the enable stays clear after the walk's table line has arrived
  localparam int        BME_OFF_AFTER = 64;

  // AXI IDs: the function under test below 128, the bystander above
  localparam int        ID_HOLD       = 1;
  localparam int        ID_QUEUED     = 8;
  localparam int        ID_FAULT      = 100;
  localparam int        ID_CHECK      = 101;
  localparam int        ID_OTHER      = 128;

  int    func;
  int    other;
  addr_t base[MAX_FUNCS];

  `include "ebl_case_common.svh"

  // ==========================================================================
  // Internal-tag completions of the function under test at the receive port
  // ==========================================================================

  longint table_cpl_cycle = -1;

  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && tb_top.rx_valid && tb_top.rx_ready) begin
      for (int s = 0; s < SEGS; s++) begin
        ebl_tlp header;
        if (!tb_top.rx_sop[s]) continue;
        header = new();
        header.unpack(tb_top.rx_hdr[HDR_W * s +: HDR_W]);
        if (header.is_cpl() && rid_func(header.requester) == func &&
            int'(header.tag) >= tb_top.NUM_TAGS)
          table_cpl_cycle = cycle;
      end
    end
  end

  // ==========================================================================
  // Bystander traffic
  // ==========================================================================

  bit         other_running;
  ebl_axi_req other_reqs[$];

  // reads and writes of another function for as long as the case runs
  task automatic other_traffic();
    int index;
    index = 0;
    while (other_running) begin
      addr_t at;
      at = base[other] + addr_t'(index % 64) * 4096;
      other_reqs.push_back(tb_top.dma.read(ID_OTHER + index % 32, at, index % 4, other, PASID));
      other_reqs.push_back(tb_top.dma.write(ID_OTHER + 32 + index % 32, at + WINDOW / 2,
                                            index % 4, other, PASID, -1, index));
      index++;
      tb_top.idle(150);
    end
  endtask

  // ==========================================================================
  // BME fault answered through a fault record
  // ==========================================================================

  // A read whose walk meets BME clear must stay queued until BME is set
  // again. A 4 KB read at the smallest block quota, answered late by the
  // host, keeps the translated reads queued behind it, and the faulting read
  // waits behind those.
  task automatic closure_fault_bme_record();
    ebl_axi_req hold_read;
    ebl_axi_req queued[$];
    ebl_axi_req fault_read;
    ebl_axi_req check_read;
    longint     dma_before;
    longint     tables_before;
    longint     enable_seq;
    longint     begun;
    int         queued_slverr;
    int         record_seq;
    int         msi_seq;
    bit [31:0]  record[4];
    bit [31:0]  tail;
    bit [31:0]  status;

    case_begin("closure_fault_bme_record");

    // tables, fault rings and the record's vector
    tb_top.drv.setup_identity(func, PASID, base[func], WINDOW);
    tb_top.drv.map_page(func, PASID, FAULT_VA, base[func] + WINDOW / 2, PAGE_4K);
    tb_top.drv.fault_ring_setup(func, 16, 1, FLT_VECTOR);
    tb_top.drv.msix_setup(func, FLT_VECTOR);
    tb_top.drv.setup_identity(other, PASID, base[other], WINDOW);
    tb_top.drv.fault_ring_setup(other, 16);
    tb_top.drv.sync(func);
    tb_top.drv.sync(other);

    // the two pages of the queued reads in the TLB
    for (int page = 0; page < 2; page++) begin
      ebl_axi_req warm;
      warm = tb_top.dma.read(ID_CHECK, base[func] + addr_t'(page) * 4096, 0, func, PASID);
      tb_top.dma.wait_done(warm);
      if (!all_resp(warm, AXI_OKAY)) fail("warm-up read not OKAY");
    end

    // the block quota taken by one 4 KB read
    tb_top.drv.reg_write(0, int'(REG_BLK_QUOTA) + 4 * func, BLK_QUOTA_MIN);
    tb_top.drv.sync(0);
    latency_min = HOLD_LATENCY;
    latency_max = HOLD_LATENCY;
    dma_before  = tb_top.rc.dma_reads;
    hold_read   = tb_top.dma.read(ID_HOLD, base[func], 31, func, PASID);
    begun       = cycle;
    while (tb_top.rc.dma_reads - dma_before < 4096 / func_mrrs[func] && cycle - begun < 5000)
      @(posedge tb_top.clk);
    latency_min = 100;
    latency_max = 300;
    if (tb_top.rc.dma_reads - dma_before < 4096 / func_mrrs[func])
      fail("the 4 KB read did not send all its memory reads");
    other_running = 1;
    fork
      other_traffic();
    join_none

    // translated reads queued behind the quota
    for (int i = 0; i < QUEUED_READS; i++)
      queued.push_back(tb_top.dma.read(ID_QUEUED + i, base[func] + 4096 + addr_t'(i) * 64, 0,
                                       func, PASID));
    begun = cycle;
    while (!queued[QUEUED_READS - 1].accepted && cycle - begun < 5000) @(posedge tb_top.clk);
    if (!queued[QUEUED_READS - 1].accepted) fail("the queued reads were not accepted");

    // the faulting read, its first table read held by the host
    tb_top.rc.hold_tables[func] = 1;
    tables_before = tb_top.rc.table_reads_func[func];
    fault_read    = tb_top.dma.read(ID_FAULT, FAULT_VA, 0, func, PASID);
    begun         = cycle;
    while (tb_top.rc.table_reads_func[func] == tables_before && cycle - begun < 5000)
      @(posedge tb_top.clk);
    if (tb_top.rc.table_reads_func[func] == tables_before) fail("the walk sent no table read");
    tb_top.idle(50);
    foreach (queued[i])
      if (queued[i].done)
        fail($sformatf("%s answered before the quota was freed", queued[i].sprint()));
    if (hold_read.done || fault_read.done) fail("a read answered before its host completions");

    // BME clear while the walk's line arrives and its next read is due
    foreach (queued[i]) queued[i].may_error = 1;
    fault_read.xlate.fault = FLT_BME;
    fault_read.exp_error   = 1;
    fault_read.why         = "fault 10, BME";
    fault_read.exp_data.delete();
    expect_fault(fault_read);
    expect_msi(func, FLT_VECTOR);
    tb_top.ctl.set_bme(func, 0);
    tb_top.idle(8);
    table_cpl_cycle = -1;
    tb_top.rc.hold_tables[func] = 0;
    tb_top.rc.release_held(2);
    begun = cycle;
    while (table_cpl_cycle < 0 && cycle - begun < 2000) @(posedge tb_top.clk);
    if (table_cpl_cycle < 0) fail("the held table line never reached the block");
    tb_top.idle(BME_OFF_AFTER);
    if (fault_read.done)
      fail("the faulting read reached its queue head while BME was clear");
    enable_seq = tx_seq;
    tb_top.ctl.set_bme(func, 1);
    note($sformatf("BME clear for %0d cycles, table line at %0d",
                   cycle - tb_top.ctl.bme_off_cycle[func], table_cpl_cycle));

    // every read answered, the queued ones in full either way
    tb_top.dma.wait_done(hold_read, 4 * timeout_cycles);
    foreach (queued[i]) tb_top.dma.wait_done(queued[i], 4 * timeout_cycles);
    tb_top.dma.wait_done(fault_read, 4 * timeout_cycles);
    if (!all_resp(hold_read, AXI_OKAY)) fail("the 4 KB read sent before BME cleared not OKAY");
    // The queue is served in order, so the reads whose turn came while BME
    // was clear are the oldest ones.
    queued_slverr = 0;
    foreach (queued[i]) begin
      if (all_resp(queued[i], AXI_SLVERR)) begin
        if (queued_slverr != i)
          fail($sformatf("%s answered SLVERR behind a read answered OKAY", queued[i].sprint()));
        queued_slverr++;
      end else if (!all_resp(queued[i], AXI_OKAY)) begin
        fail($sformatf("%s answered with mixed responses", queued[i].sprint()));
      end
    end
    note($sformatf("%0d of %0d queued reads answered SLVERR while BME was clear", queued_slverr,
                   QUEUED_READS));
    if (!all_resp(fault_read, AXI_SLVERR)) fail("read whose walk faulted with BME not SLVERR");

    // the record and its interrupt
    begun = cycle;
    do begin
      tb_top.drv.reg_read(func, REG_FLT_TAIL, tail);
      if (tail == 0) tb_top.idle(100);
    end while (tail == 0 && cycle - begun < 20000);
    if (tail != 1) begin
      fail($sformatf("FLT_TAIL %0d, expected one record", tail));
    end else begin
      for (int i = 0; i < 4; i++) record[i] = host.read32(tb_top.drv.flt_base[func] + 4 * i);
      note($sformatf("fault record %h %h %h %h", record[3], record[2], record[1], record[0]));
      if (record[0][3:0] != FLT_BME)
        fail($sformatf("record code %0d, expected BME", record[0][3:0]));
      if (record[0][4]) fail("record marks a write");
      if (record[0][13:8] != func)
        fail($sformatf("record names function %0d, expected %0d", record[0][13:8], func));
      if (record[1][19:0] != PASID)
        fail($sformatf("record PASID %0h, expected %0h", record[1][19:0], PASID));
      if ({record[3], record[2]} != FAULT_VA)
        fail($sformatf("record address %h, expected %h", {record[3], record[2]}, FAULT_VA));
    end
    tb_top.drv.reg_read(func, REG_FLT_STATUS, status);
    if (status[0]) fail("FLT_STATUS overflow set");
    tb_top.idle(500);
    record_seq = -1;
    msi_seq    = -1;
    foreach (tb_top.rc.ring_log[i])
      if (tb_top.rc.ring_log[i].addr == tb_top.drv.flt_base[func])
        record_seq = int'(tb_top.rc.ring_log[i].seq);
    foreach (tb_top.rc.msix_log[i])
      if (tb_top.rc.msix_log[i].addr == msi_addr(func, FLT_VECTOR))
        msi_seq = int'(tb_top.rc.msix_log[i].seq);
    if (record_seq < 0) fail("no fault record reached the host");
    if (msi_seq < 0) fail("no MSI-X message for the record");
    else if (msi_seq < record_seq) fail("the record's MSI-X message went ahead of the record");

    // the walk ended with the fault
    foreach (tx_log[i])
      if (tx_log[i].seq >= enable_seq && tx_log[i].is_mrd() &&
          rid_func(tx_log[i].requester) == func && tx_log[i].addr >= TABLE_BASE &&
          tx_log[i].addr < TABLE_END)
        fail($sformatf("table read after the walk met BME clear: %s", tx_log[i].sprint()));

    // the function translates again, the bystander saw nothing
    tb_top.drv.reg_write(0, int'(REG_BLK_QUOTA) + 4 * func, tb_top.RDBUF_BYTES / 64 / 4);
    tb_top.drv.sync(0);
    check_read = tb_top.dma.read(ID_CHECK, FAULT_VA, 0, func, PASID);
    tb_top.dma.wait_done(check_read);
    if (!all_resp(check_read, AXI_OKAY)) fail("read of the page after BME was set again not OKAY");
    other_running = 0;
    tb_top.dma.wait_idle();
    foreach (other_reqs[i])
      if (!all_resp(other_reqs[i], AXI_OKAY))
        fail($sformatf("%s of the other function not OKAY", other_reqs[i].sprint()));
    tb_top.drv.reg_read(other, REG_FLT_TAIL, tail);
    if (tail != 0) fail($sformatf("FLT_TAIL %0d of the other function, expected 0", tail));
    note($sformatf("%0d requests of the other function answered OKAY", other_reqs.size()));
    case_end();
  endtask

  // ==========================================================================
  // Run one case
  // ==========================================================================

  initial begin
    case_select("closure_fault_bme_record");
    tb_top.start(100, 300, TIMEOUT);
    func  = tb_top.NF > 2 ? 2 : tb_top.NF - 1;
    other = tb_top.NF > 1 ? 1 : 0;
    if (func == other) fail("the case needs two functions");
    base[func]  = tb_top.drv.alloc_data(WINDOW);
    base[other] = tb_top.drv.alloc_data(WINDOW);

    case (case_name)
      "closure_fault_bme_record": closure_fault_bme_record();
      default: fail($sformatf("no case %s", case_name));
    endcase
    tb_top.finish_test();
  end

endmodule
