// ============================================================================
// ebl_itag_storm.sv : random resets over internal-tag users
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam bit [31:0] TIMEOUT  = 32'h0000_2000;
  localparam int        PASID    = 1;
  localparam addr_t     VA       = 64'h0000_7000_0000_0000;
  localparam int        LANES    = 6;
  localparam int        RING     = 16;
  localparam int        READS    = 4;
  localparam int        WALK_CAP = 8;
  localparam int        GROUP    = 3;

  // A BME fall lands up to SPREAD cycles after the ring's tail write, and a
  // reset request up to SKEW cycles either side of the BME fall.
  localparam int        SPREAD   = 24;
  localparam int        SKEW     = 2;

  // Quiet rounds reset one VF at a time with the transmit port nearly shut,
  // the BME fall this many cycles after the tail write and the reset
  // request one cycle after it or with it.
  localparam int        QUIET_FIRST = 6;
  localparam int        QUIET_SPAN  = 16;
  localparam int        QUIET_VFS   = 4;

  typedef enum int {
    HIT_NONE,
    HIT_BME,
    HIT_FLR,
    HIT_BOTH
  } hit_e;

  `include "ebl_case_common.svh"

  int     rounds = 48;
  addr_t  phys;
  int     lane_func[LANES];
  bit     programmed[MAX_FUNCS];
  longint tail_cycle[MAX_FUNCS];
  int     tail_count[MAX_FUNCS];
  int     wait_serial[MAX_FUNCS];
  int     sweep;
  int     quiet_sweep;
  int     counts[string];
  int     lanes_armed;
  bit     link_busy;
  bit     touched[MAX_FUNCS];

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic addr_t va_of(int f, int round, int page);
    return VA + addr_t'(f) * 64'h10_0000_0000 + addr_t'(round) * 64'h20_0000 + addr_t'(page) * 4096;
  endfunction

  function automatic addr_t pa_of(int f, int page);
    return phys + addr_t'(f) * 64'h4_0000 + addr_t'(page % 64) * 4096;
  endfunction

  function automatic void count(string what);
    if (!counts.exists(what)) counts[what] = 0;
    counts[what]++;
  endfunction

  // internal pool size of this build
  function automatic int pool_size();
    return (2 * tb_top.NF > 64) ? (1 << $clog2(2 * tb_top.NF)) : 64;
  endfunction

  function automatic int pool_free();
    return int'(tb_top.dut.u_dma_req.u_tags.u_itags.free_count);
  endfunction

  // internal tags held by a function, quarantined ones included
  function automatic int held(int f);
    return int'(tb_top.dut.u_dma_req.u_tags.u_itags.int_used[f]);
  endfunction

  task automatic wait_until(longint when);
    while (cycle < when) @(posedge tb_top.clk);
  endtask

  // ==========================================================================
  // Tail writes taken on the receive port
  // ==========================================================================

  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && tb_top.rx_valid && tb_top.rx_ready) begin
      for (int s = 0; s < SEGS; s++) begin
        ebl_tlp tlp;
        int     f;
        if (!tb_top.rx_sop[s]) continue;
        tlp = new();
        tlp.unpack(tb_top.rx_hdr[HDR_W * s +: HDR_W]);
        f = int'(tb_top.rx_func[FUNC_W * s +: FUNC_W]);
        if (!tlp.is_mwr() || f >= MAX_FUNCS) continue;
        if (tlp.addr == bar0_addr(f, int'(REG_CMD_TAIL))) begin
          tail_cycle[f] = cycle;
          tail_count[f]++;
        end
      end
    end
  end

  // ==========================================================================
  // Work of one function
  // ==========================================================================

  task automatic program_function(int f);
    tb_top.drv.setup_pasid_table(f, 16);
    void'(tb_top.drv.add_pasid(f, PASID));
    tb_top.drv.fault_ring_setup(f, 64);
    tb_top.drv.cmd_ring_setup(f, RING);
    tb_top.drv.sync(f);
    programmed[f] = 1;
  endtask

  // Reads of a fresh 2 MB region, each on its own leaf line, so that every
  // one misses and walks, and the mapped line after each can be prefetched.
  task automatic start_reads(int f, int round, ref ebl_axi_req reads[$]);
    longint begun;
    for (int page = 0; page < 8 * READS + 8; page++)
      tb_top.drv.map_page(f, PASID, va_of(f, round, page), pa_of(f, page), PAGE_4K);
    for (int i = 0; i < READS; i++) begin
      ebl_axi_req req;
      req = tb_top.dma.read((4 * f + i) % 256, va_of(f, round, 8 * i) + 128 * $urandom_range(7, 0),
                            $urandom_range(3, 0), f, PASID);
      req.may_error = 1;
      reads.push_back(req);
    end
    begun = cycle;
    foreach (reads[i])
      while (!reads[i].accepted && cycle - begun < 20000) @(posedge tb_top.clk);
  endtask

  // one invalidation of the region and a WAIT behind it, on one tail write
  task automatic push_commands(int f, int round, output bit [31:0] value);
    int     seen;
    longint begun;
    seen  = tail_count[f];
    value = 32'h5700_0000 | (f << 16) | (wait_serial[f]++ & 16'hFFFF);
    if ($urandom_range(1, 0))
      tb_top.drv.cmd_push(f, tb_top.drv.make_cmd(CMD_INV_RANGE, PASID, va_of(f, round, 0), 9), 0);
    else tb_top.drv.cmd_push(f, tb_top.drv.make_cmd(CMD_INV_PASID, PASID), 0);
    tb_top.drv.cmd_wait(f, value);
    begun = cycle;
    while (tail_count[f] == seen && cycle - begun < 20000) @(posedge tb_top.clk);
    if (tail_count[f] == seen) fail($sformatf("function %0d: tail write not taken", f));
  endtask

  // The WAIT completes, possibly after a read error that a BME fall left,
  // which software clears so that the ring reads its line again.
  task automatic finish_ring(int f, bit [31:0] value, bit may_stop);
    bit [31:0] status;
    longint    begun;
    begun = cycle;
    while (host.read32(tb_top.drv.wait_status[f]) != value) begin
      if (cycle - begun > 6 * timeout_cycles) begin
        bit [31:0] head;
        bit [31:0] tail;
        tb_top.drv.reg_read(f, REG_CMD_HEAD, head);
        tb_top.drv.reg_read(f, REG_CMD_TAIL, tail);
        fail($sformatf("function %0d: WAIT %h not written within %0d cycles, head %0d tail %0d",
                       f, value, 6 * timeout_cycles, head, tail));
        return;
      end
      tb_top.idle(100);
      tb_top.drv.reg_read(f, REG_CMD_STATUS, status);
      if (status[0]) begin
        if (!may_stop || status[3:1] != 3'(CMD_ERR_READ)) begin
          fail($sformatf("function %0d: CMD_STATUS %h after the disruption", f, status));
          return;
        end
        count("ring read error cleared");
        tb_top.drv.reg_write(f, REG_CMD_STATUS, 32'h1);
      end
    end
  endtask

  // ==========================================================================
  // Disruptions
  // ==========================================================================

  // next step of the sweep over the BME fall and the reset request
  function automatic void next_offsets(output int fall, output int skew);
    skew  = sweep % (2 * SKEW + 1) - SKEW;
    fall  = SKEW + (sweep / (2 * SKEW + 1)) % SPREAD;
    sweep++;
  endfunction

  function automatic void next_quiet_offsets(output int fall, output int skew);
    fall = QUIET_FIRST + quiet_sweep % QUIET_SPAN;
    skew = (quiet_sweep / QUIET_SPAN) % 2 == 0 ? 1 : 0;
    quiet_sweep++;
  endfunction

  task automatic hit(int f, hit_e kind, longint base, bit quiet);
    int     fall;
    int     skew;
    longint took;
    if (quiet) next_quiet_offsets(fall, skew);
    else next_offsets(fall, skew);
    if ($test$plusargs("trace_storm"))
      note($sformatf("function %0d: %s, BME fall %0d and reset %0d cycles after the tail write",
                     f, kind.name(), fall, fall + skew));
    allow_errors(f);

    // A BME fault record stays queued until BME is set again, so it may be
    // written in any later round.
    if (kind inside {HIT_BME, HIT_BOTH}) lenient_faults[f] = 1;

    // The tail write may still be inside the block when the reset request
    // rises, and it is then dropped as a write to an unmapped offset.
    if (kind inside {HIT_FLR, HIT_BOTH}) allow_event_of(f, ERR_UNMAPPED_WR);
    fork
      if (kind inside {HIT_BME, HIT_BOTH}) begin
        wait_until(base + fall);
        @(negedge tb_top.clk);
        tb_top.ctl.set_bme(f, 0);
      end
      if (kind inside {HIT_FLR, HIT_BOTH}) begin
        wait_until(base + fall + skew);
        tb_top.drv.forget_function(f);
        programmed[f] = 0;
        tb_top.ctl.flr(f, took);
      end
    join
    count(kind.name());
  endtask

  task automatic lane_round(int f, int round, hit_e kind, bit quiet = 0);
    ebl_axi_req reads[$];
    bit [31:0]  value;
    touched[f] = 1;
    allow_func_code.delete(f * 32 + int'(ERR_UNMAPPED_WR));
    if (!programmed[f]) program_function(f);
    if (!quiet) start_reads(f, round, reads);
    push_commands(f, round, value);
    lanes_armed++;
    if (kind != HIT_NONE) hit(f, kind, tail_cycle[f], quiet);

    // a link down of the round ends before the function is touched again
    while (link_busy) @(posedge tb_top.clk);
    if (kind inside {HIT_BME, HIT_BOTH}) begin
      tb_top.idle($urandom_range(300, 20));
      tb_top.ctl.set_bme(f, 1);
    end
    foreach (reads[i]) tb_top.dma.wait_done(reads[i], 4 * timeout_cycles);
    if (kind inside {HIT_NONE, HIT_BME} && programmed[f]) finish_ring(f, value, kind == HIT_BME);
  endtask

  task automatic link_round(int round);
    longint base;
    longint took;
    while (lanes_armed < LANES) @(posedge tb_top.clk);
    base = 0;
    for (int lane = 0; lane < LANES; lane++)
      if (tail_cycle[lane_func[lane]] > base) base = tail_cycle[lane_func[lane]];
    wait_until(base + $urandom_range(SPREAD, 0));
    allow_errors(-1);
    for (int f = 0; f < tb_top.NF; f++) begin
      tb_top.drv.forget_function(f);
      programmed[f] = 0;
    end
    tb_top.ctl.set_link(0);
    tb_top.ctl.wait_link_resets(took);
    tb_top.idle($urandom_range(100, 10));
    tb_top.ctl.set_link(1);
    link_busy = 0;
    count("link down");
  endtask

  // ==========================================================================
  // Storm
  // ==========================================================================

  // Each round gives every lane a function, the PF in lane 0 and the VFs in
  // turn in the others. Only VFs are reset on flr_req.
  task automatic storm();
    int next_vf;
    next_vf = $urandom_range(tb_top.NF - 2, 0);
    for (int round = 0; round < rounds; round++) begin
      bit   link;
      hit_e kinds[LANES];

      // every fourth round is quiet
      if (round % 4 == 3 && tb_top.NF > 1) begin
        tx_ready_pct = 2;
        if ($test$plusargs("trace_storm")) note($sformatf("round %0d: quiet", round));
        for (int i = 0; i < QUIET_VFS; i++) begin
          lanes_armed = 0;
          lane_round(1 + next_vf, round, HIT_BOTH, 1);
          next_vf = (next_vf + 1) % (tb_top.NF - 1);
        end
        count("quiet round");
        continue;
      end

      link = round > 0 && $urandom_range(7, 0) == 0;
      tx_ready_pct = $urandom_range(1, 0) ? 2 : $urandom_range(100, 20);
      for (int lane = 0; lane < LANES; lane++) begin
        int pick;
        if (lane == 0 || tb_top.NF == 1) lane_func[lane] = 0;
        else begin
          lane_func[lane] = 1 + next_vf;
          next_vf = (next_vf + 1) % (tb_top.NF - 1);
        end
        pick = $urandom_range(99, 0);
        if (link || lane_func[lane] == 0) kinds[lane] = pick < 50 ? HIT_BME : HIT_NONE;
        else kinds[lane] = pick < 55 ? HIT_BOTH : pick < 75 ? HIT_FLR : pick < 92 ? HIT_BME :
                                       HIT_NONE;
        if (link && kinds[lane] == HIT_NONE) kinds[lane] = HIT_BME;
      end
      if (tb_top.NF > 1)
        for (int lane = 1; lane < LANES; lane++)
          for (int other = 0; other < lane; other++)
            if (lane_func[other] == lane_func[lane]) kinds[lane] = HIT_NONE;
      if ($test$plusargs("trace_storm"))
        note($sformatf("round %0d: transmit ready %0d%%%s", round, tx_ready_pct,
                       link ? ", link down" : ""));
      lanes_armed = 0;
      link_busy   = link;
      fork
        if (link) link_round(round);
      join_none
      for (int lane = 0; lane < LANES; lane++) begin
        automatic int   f    = lane_func[lane];
        automatic hit_e kind = kinds[lane];
        automatic int   r    = round;
        automatic bit   dup  = 0;
        for (int other = 0; other < lane; other++) if (lane_func[other] == f) dup = 1;
        if (dup) begin
          lanes_armed++;
          continue;
        end
        fork
          lane_round(f, r, link && kind == HIT_NONE ? HIT_BME : kind);
        join_none
      end
      wait fork;
      count("round");
    end
  endtask

  // ==========================================================================
  // End checks
  // ==========================================================================

  // Every internal tag is back in the pool, and each function walks up to
  // its cap at once and completes a ring command again.
  task automatic check_whole(int funcs[$]);
    longint begun;
    tx_ready_pct = 90;
    tb_top.settle();
    begun = cycle;
    while (pool_free() != pool_size() && cycle - begun < 4 * timeout_cycles)
      @(posedge tb_top.clk);
    if (pool_free() != pool_size())
      fail($sformatf("%0d of %0d internal tags free after the storm", pool_free(), pool_size()));
    foreach (funcs[i])
      if (held(funcs[i]) != 0)
        fail($sformatf("function %0d still holds %0d internal tags", funcs[i], held(funcs[i])));

    // a few functions at a time, so that no walk waits past its deadline
    foreach (funcs[i]) begin
      automatic int f = funcs[i];
      if (i % GROUP == 0) wait fork;
      fork
        begin
          ebl_axi_req reads[$];
          bit [31:0]  value;
          if (!programmed[f]) program_function(f);
          for (int w = 0; w < WALK_CAP; w++) begin
            tb_top.drv.map_page(f, PASID, va_of(f, rounds + 1 + w, 0), pa_of(f, w), PAGE_4K);
            reads.push_back(tb_top.dma.read((4 * f + w % 4) % 256, va_of(f, rounds + 1 + w, 0),
                                            0, f, PASID));
          end
          value = 32'h5E00_0000 | (f << 16);
          tb_top.drv.inv_func(f);
          tb_top.drv.cmd_wait(f, value);
          foreach (reads[w]) begin
            tb_top.dma.wait_done(reads[w], 4 * timeout_cycles);
            if (!all_resp(reads[w], AXI_OKAY))
              fail($sformatf("function %0d: walk %0d after the storm not answered OKAY", f, w));
          end
          finish_ring(f, value, 0);
        end
      join_none
    end
    wait fork;
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  task automatic test_itag_storm();
    int    funcs[$];
    string report;
    sweep       = $urandom_range(SPREAD * (2 * SKEW + 1) - 1, 0);
    quiet_sweep = $urandom_range(2 * QUIET_SPAN - 1, 0);
    void'($value$plusargs("rounds=%d", rounds));
    allow_event(ERR_CPL_TIMEOUT);
    allow_event(ERR_CPL_UNEXPECT);
    storm();
    for (int f = 0; f < tb_top.NF; f++) if (touched[f]) funcs.push_back(f);
    check_whole(funcs);
    report = "";
    foreach (counts[what]) report = {report, $sformatf(" %s %0d,", what, counts[what])};
    note($sformatf("ran%s", report));
  endtask

  initial begin
    case_select("test_itag_storm");
    tb_top.start(20, 60, TIMEOUT);
    phys = tb_top.drv.alloc_data(64'h100_0000, 64'h20_0000);
    case_begin(case_name);
    case (case_name)
      "test_itag_storm": test_itag_storm();
      default: fail($sformatf("no case %s", case_name));
    endcase
    case_end();
    tb_top.finish_test();
  end

endmodule
