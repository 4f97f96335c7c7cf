// ============================================================================
// ebl_perf.sv : read bandwidth, TLB-miss stream and error injection
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int    PASID = 1;
  localparam addr_t VA    = 64'h0000_2000_0000_0000;

  // Gen5 x16 after 128b/130b coding, in thousandths of a byte per 533 MHz cycle
  localparam int LINK_MILLI = 118227;

  // 1.5 us at 533 MHz
  localparam int ROUND_TRIP = 800;

  // per-TLP overhead of the link model, bytes
  localparam int TLP_OVERHEAD = 20;

  bit    full;
  int    scale;
  int    nfuncs;
  addr_t window;

  // reads of 512 bytes kept in flight until count are done, returns bytes per cycle
  task automatic read_stream(int count, int funcs_used, addr_t stride, int pages,
                             output real rate, input int skip_func = -1);
    longint start;
    longint bytes0;
    int     issued;
    start  = cycle;
    bytes0 = tb_top.dma.read_bytes;
    issued = 0;
    while (issued < count) begin
      if (tb_top.dma.outstanding() < 400) begin
        int func;
        func = issued % funcs_used;
        void'(tb_top.dma.read(func * 64 + issued % 64, VA + addr_t'((issued / funcs_used) % pages) * stride +
                              512 * ((issued / funcs_used / pages) % 8), 3, func, PASID));
        issued++;
      end else begin
        @(posedge tb_top.clk);
      end
    end
    tb_top.dma.wait_idle();
    rate = real'(tb_top.dma.read_bytes - bytes0) / real'(cycle - start);
  endtask

  task automatic bandwidth();
    real rate;
    real link_payload;
    link_rate_milli = LINK_MILLI;
    latency_min     = ROUND_TRIP - 100;
    latency_max     = ROUND_TRIP + 100;
    split_pct       = 100;
    rready_pct      = 100;
    read_stream(4000 * scale, nfuncs, 4096, 512, rate);
    link_payload = LINK_MILLI / 1000.0 * 64.0 / (64.0 + TLP_OVERHEAD);
    $display("EBL_MEASURE read_bandwidth %.1f percent 90", 100.0 * rate / link_payload);
    note($sformatf("read bandwidth %.1f B/cycle, link model payload %.1f B/cycle", rate,
                   link_payload));
    if (rate < 0.9 * link_payload)
      fail($sformatf("read bandwidth %.1f%% of the link model, target 90%%",
                     100.0 * rate / link_payload));
  endtask

  // a sequential 4 KB stream that misses the TLB on every page, against one that hits
  task automatic tlb_stream();
    real hit_rate;
    real miss_rate;
    longint start;
    longint bytes0;
    latency_min = ROUND_TRIP;
    latency_max = ROUND_TRIP;
    for (int p = 0; p < 16; p++) void'(tb_top.dma.read(p, VA + addr_t'(p) * 4096, 31, 0, PASID));
    tb_top.dma.wait_idle();
    start  = cycle;
    bytes0 = tb_top.dma.read_bytes;
    for (int i = 0; i < 200 * scale; i++)
      void'(tb_top.dma.read(i % 256, VA + addr_t'(i % 16) * 4096, 31, 0, PASID));
    tb_top.dma.wait_idle();
    hit_rate = real'(tb_top.dma.read_bytes - bytes0) / real'(cycle - start);
    start  = cycle;
    bytes0 = tb_top.dma.read_bytes;
    for (int i = 0; i < 200 * scale; i++)
      void'(tb_top.dma.read(i % 256, VA + 64'h100_0000 + addr_t'(i) * 4096, 31, 0, PASID));
    tb_top.dma.wait_idle();
    miss_rate = real'(tb_top.dma.read_bytes - bytes0) / real'(cycle - start);
    $display("EBL_MEASURE tlb_miss_stream %.1f percent 90", 100.0 * miss_rate / hit_rate);
    note($sformatf("TLB-miss stream %.1f B/cycle, hit stream %.1f B/cycle", miss_rate, hit_rate));
    if (miss_rate < 0.9 * hit_rate)
      fail($sformatf("TLB-miss stream at %.1f%% of the hit stream, target 90%%",
                     100.0 * miss_rate / hit_rate));
  endtask

  // one TLP in 500 of the whole stream gets an error, all of them function 1's,
  // and the others must keep 95%
  task automatic injection();
    real    clean[MAX_FUNCS];
    real    dirty[MAX_FUNCS];
    longint start;
    longint bytes0[MAX_FUNCS];
    int     reads;
    if (nfuncs < 2) begin
      fail("error injection needs two functions");
      return;
    end
    reads = full ? 100000 : 6000;
    latency_min = 200;
    latency_max = 1600;
    link_rate_milli = 0;
    for (int pass = 0; pass < 2; pass++) begin
      real rate;
      for (int f = 0; f < nfuncs; f++) bytes0[f] = tb_top.dma.read_bytes_func[f];
      start = cycle;
      if (pass == 1) begin
        inject_func  = 1;
        inject_rate  = 500 / nfuncs;
        inject_kinds = '{INJ_DROP, INJ_POISON, INJ_UR, INJ_CA, INJ_UR_PARTIAL, INJ_BAD_BC,
                         INJ_BAD_LA, INJ_BAD_LEN, INJ_DUP, INJ_BAD_TAG, INJ_BAD_RID};
      end
      read_stream(reads, nfuncs, 4096, 64, rate);
      for (int f = 0; f < nfuncs; f++) begin
        real span;
        span = real'(tb_top.dma.last_done_func[f] - start);
        if (pass == 0) clean[f] = real'(tb_top.dma.read_bytes_func[f] - bytes0[f]) / span;
        else dirty[f] = real'(tb_top.dma.read_bytes_func[f] - bytes0[f]) / span;
      end
    end
    inject_rate = 0;
    inject_func = -1;
    begin
      int total;
      total = 0;
      for (int kind = 1; kind < INJ_KINDS; kind++) begin
        ebl_inject_e name;
        total += injected[kind];
        name = ebl_inject_e'(kind);
        if (injected[kind] != 0) note($sformatf("injected %s: %0d", name.name(), injected[kind]));
      end
      $display("EBL_MEASURE injected_errors %0d count 1", total);
      if (total == 0) fail("no error was injected");
    end
    for (int f = 0; f < nfuncs; f++) begin
      if (f == 1) continue;
      $display("EBL_MEASURE function%0d_kept %.1f percent 95", f, 100.0 * dirty[f] / clean[f]);
      if (dirty[f] < 0.95 * clean[f])
        fail($sformatf("function %0d lost %.1f%% of its throughput to another's errors", f,
                       100.0 - 100.0 * dirty[f] / clean[f]));
    end
  endtask

  initial begin
    full   = $test$plusargs("full");
    scale  = full ? 10 : 1;
    tb_top.test_name = full ? "perf_full" : "perf";
    tb_top.start(ROUND_TRIP, ROUND_TRIP, 32'h0000_8000);
    nfuncs = tb_top.NF < 4 ? tb_top.NF : 4;
    window = 64'h200_0000;
    tb_top.ctl.set_all_sizes(256, 512);
    for (int f = 0; f < nfuncs; f++) tb_top.drv.setup_identity(f, PASID, VA, window, 4);
    tb_top.ctl.set_credits(FC_NONPOSTED, 128, 0, 1);
    bandwidth();
    tlb_stream();
    injection();
    tb_top.finish_test();
  end

endmodule
