// ============================================================================
// ebl_flr_ring_itag.sv : function resets around a ring's internal tag
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int        LATENCY_MIN = 10;
  localparam int        LATENCY_MAX = 30;
  localparam bit [31:0] TIMEOUT     = 32'h0000_2000;
  localparam int        RING_SIZE   = 2;
  localparam int        PASID       = 5;
  localparam addr_t     VA          = 64'h0000_7000_0000_0000;
  localparam longint    STEP_LIMIT  = 40000;

  // BME falls from two cycles before to two cycles after the reset request
  localparam int        BME_LEAD    = 2;

  // first reset cycle after the CMD_TAIL write, leaving room for the BME lead
  localparam int        FIRST_RESET = BME_LEAD + 1;

  // The controller takes a transmit beat in 2% of cycles from the CMD_TAIL
  // write to flr_done. Line reads granted before the reset then wait at the
  // port for tens of cycles, so more of them are withdrawn at the BME fall
  // or retired by the reset before they are sent.
  localparam int        SLOW_TX_PCT = 2;

  `include "ebl_case_common.svh"

  addr_t phys;
  int    window;

  // ==========================================================================
  // Ring tag takes around each reset
  // ==========================================================================

  // Counts only. A hit is a ring take of the VF under test that is not
  // granted within two cycles while the VF is quiesced in the cycle after
  // the take.
  int    armed = -1;
  int    take_age;
  bit    take_granted;
  bit    take_quiesced;
  int    hits;
  int    hit_resets[int];

  always @(posedge tb_top.clk) begin
    if (armed >= 0 && tb_top.rst_n) begin
      if (take_age > 0) begin
        take_age++;
        if (tb_top.dut.u_dma_req.u_tags.int_gnt[ITAG_INVAL]) take_granted = 1;
        if (take_age == 2 && tb_top.dut.u_func_mgr.quiesce[armed]) take_quiesced = 1;
        if (take_age == 3) begin
          if (!take_granted && take_quiesced) hits++;
          take_age = 0;
        end
      end
      if (take_age == 0 && tb_top.dut.u_dma_req.u_tags.int_take &&
          tb_top.dut.u_dma_req.u_tags.u_itags.user == ITAG_INVAL &&
          int'(tb_top.dut.u_dma_req.u_tags.int_take_func) == armed) begin
        take_age      = 1;
        take_granted  = 0;
        take_quiesced = 0;
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic addr_t va_of(int f, int page);
    return VA + addr_t'(f) * 64'h10_0000_0000 + addr_t'(page) * 64'h20_0000;
  endfunction

  function automatic addr_t pa_of(int f, int page);
    return phys + addr_t'(f) * 64'h1_0000 + addr_t'(page) * 4096;
  endfunction

  bit ring_on[MAX_FUNCS];

  // A ring of four commands at the function's own base, which is kept
  // across resets. Registers are at their reset values after flr_done.
  task automatic ring_setup(int f);
    if (tb_top.drv.cmd_base[f] == 0) tb_top.drv.cmd_base[f] = tb_top.drv.alloc_ring(4096);
    tb_top.drv.cmd_entries[f] = 1 << RING_SIZE;
    tb_top.drv.cmd_tail[f]    = 0;
    tb_top.drv.reg_write64(f, REG_CMD_BASE_LO, tb_top.drv.cmd_base[f]);
    tb_top.drv.reg_write(f, REG_CMD_SIZE, RING_SIZE);
    tb_top.drv.reg_write(f, REG_CMD_CTRL, 32'h1);
    ring_on[f] = 1;
  endtask

  // Queues a WAIT and holds the receive stream until the cycle count is at
  // phase modulo NF, then returns at the clock edge that takes its CMD_TAIL
  // write. Random receive gaps are off until then.
  task automatic ring_wait_at(int f, bit [31:0] value, int phase, output longint taken_at);
    addr_t  tail;
    longint begun;
    int     gap_pct;
    int     idle_pct;
    tail        = bar0_addr(f, REG_CMD_TAIL);
    gap_pct     = rx_gap_pct;
    idle_pct    = rx_idle_pct;
    rx_gap_pct  = 0;
    rx_idle_pct = 0;
    tb_top.ctl.rx_pause = 1;
    tb_top.drv.cmd_wait(f, value);
    do @(posedge tb_top.clk); while (cycle % tb_top.NF != phase);
    @(negedge tb_top.clk);
    tb_top.ctl.rx_pause = 0;

    // the edge that takes the write
    taken_at = -1;
    begun    = cycle;
    while (taken_at < 0 && cycle - begun < 20000) begin
      @(posedge tb_top.clk);
      if (!(tb_top.rx_valid && tb_top.rx_ready)) continue;
      for (int s = 0; s < SEGS; s++) begin
        ebl_tlp tlp;
        if (!tb_top.rx_sop[s] || int'(tb_top.rx_func[FUNC_W * s +: FUNC_W]) != f) continue;
        tlp = new();
        tlp.unpack(tb_top.rx_hdr[HDR_W * s +: HDR_W]);
        if (tlp.is_mwr() && addr_t'(tlp.addr) == tail) taken_at = cycle;
      end
    end
    rx_gap_pct  = gap_pct;
    rx_idle_pct = idle_pct;
  endtask

  // ==========================================================================
  // One reset around the ring's tag request
  // ==========================================================================

  // The reset request comes reset_at cycles after the edge that takes the
  // CMD_TAIL write of a single WAIT, and BME falls bme_shift cycles from it.
  // After flr_done the ring is set up again and a new WAIT must complete.
  // The dropped WAIT must never write its status. Returns the phase modulo
  // NF, less the function number, of the edge that took the CMD_TAIL write.
  task automatic reset_step(int step, int f, int reset_at, int bme_shift, int phase,
                            output int seen_phase);
    longint    taken_at;
    longint    took;
    int        tx_pct;
    bit [31:0] dropped;
    bit [31:0] again;

    dropped    = 32'hD000_0000 | 32'(step);
    again      = 32'hA000_0000 | 32'(step);
    seen_phase = -1;
    if (!ring_on[f]) begin
      ring_setup(f);
      tb_top.drv.sync(f);
    end

    // WAIT on a slow transmit port
    tx_pct       = tx_ready_pct;
    tx_ready_pct = SLOW_TX_PCT;
    armed        = f;
    ring_wait_at(f, dropped, phase, taken_at);
    if (taken_at < 0) begin
      fail($sformatf("step %0d: CMD_TAIL write of function %0d not taken", step, f));
      armed        = -1;
      tx_ready_pct = tx_pct;
      return;
    end
    seen_phase = int'((taken_at - f) % tb_top.NF);

    // BME fall and reset request
    fork
      begin
        repeat (reset_at + bme_shift - 1) @(posedge tb_top.clk);
        @(negedge tb_top.clk);
        tb_top.ctl.set_bme(f, 0);
      end
      begin
        repeat (reset_at - 1) @(posedge tb_top.clk);
        tb_top.drv.forget_function(f);
        tb_top.ctl.flr(f, took, 20000);
      end
    join
    tb_top.idle(4);
    armed = -1;
    ring_on[f] = 0;
    tb_top.ctl.set_bme(f, 1);
    tx_ready_pct = tx_pct;
    if (took < 0) return;

    // a new WAIT completes on the ring set up again
    ring_setup(f);
    if (host.read32(tb_top.drv.wait_status[f]) != 0)
      fail($sformatf("step %0d: WAIT of function %0d dropped by its reset wrote its status",
                     step, f));
    tb_top.drv.cmd_wait(f, again);
    tb_top.drv.wait_status_is(f, again, took, STEP_LIMIT);
  endtask

  // ==========================================================================
  // Every function gets internal tags after the sweep
  // ==========================================================================

  // Every function rings a WAIT and starts two reads that each need a walk
  // of their own, all at once.
  task automatic use_every_function();
    ebl_axi_req reads[$];
    longint     took;
    for (int f = 0; f < tb_top.NF; f++) begin
      tb_top.drv.setup_pasid_table(f, 16);
      void'(tb_top.drv.add_pasid(f, PASID));
      for (int p = 0; p < 2; p++)
        tb_top.drv.map_page(f, PASID, va_of(f, p), pa_of(f, p), PAGE_4K);
      if (!ring_on[f]) ring_setup(f);
      tb_top.drv.sync(f);
    end
    for (int f = 0; f < tb_top.NF; f++) begin
      tb_top.drv.cmd_wait(f, 32'hE000_0000 | 32'(f));
      for (int p = 0; p < 2; p++)
        reads.push_back(tb_top.dma.read((2 * f + p) % 256, va_of(f, p), 0, f, PASID));
    end
    for (int f = 0; f < tb_top.NF; f++)
      tb_top.drv.wait_status_is(f, 32'hE000_0000 | 32'(f), took, STEP_LIMIT);
    foreach (reads[i]) begin
      tb_top.dma.wait_done(reads[i], STEP_LIMIT);
      if (!reads[i].done) fail($sformatf("%s not answered", reads[i].sprint()));
      else if (!all_resp(reads[i], AXI_OKAY))
        fail($sformatf("%s not answered OKAY", reads[i].sprint()));
    end
  endtask

  // ==========================================================================
  // Reset sweep
  // ==========================================================================

  // Every reset offset of the window is run once for each phase of the
  // CMD_TAIL write modulo NF relative to the VF number, each step on the
  // next VF and with the next BME offset. The write can enter a cycle later
  // than aimed, so each offset aims at its lowest phase not yet reached,
  // from the lag last seen, until it has reached them all.
  task automatic test_flr_ring_itag();
    int steps;
    int vfs;
    int lag;
    int short_offsets;
    case_begin("test_flr_ring_itag");
    if (tb_top.NF < 3) begin
      fail($sformatf("the case needs two VFs, the build has %0d functions", tb_top.NF));
      return;
    end
    vfs = tb_top.NF - 1;
    for (int f = 1; f < tb_top.NF; f++) allow_event_of(f, ERR_CPL_UNEXPECT);

    steps         = 0;
    lag           = 0;
    short_offsets = 0;
    for (int reset_at = FIRST_RESET; reset_at < FIRST_RESET + window; reset_at++) begin
      bit seen[int];
      int hits_before;
      hits_before = hits;
      for (int tries = 0; tries < 2 * tb_top.NF && seen.num() < tb_top.NF; tries++) begin
        int f;
        int shift;
        int want;
        int aim;
        int got;
        want = 0;
        while (seen.exists(want)) want++;
        f     = 1 + steps % vfs;
        shift = steps % (2 * BME_LEAD + 1) - BME_LEAD;
        aim   = (want + f - lag + 2 * tb_top.NF) % tb_top.NF;
        reset_step(steps, f, reset_at, shift, aim, got);
        steps++;
        if (got < 0) continue;
        seen[got] = 1;
        lag = (got + f - aim + tb_top.NF) % tb_top.NF;
      end
      if (seen.num() < tb_top.NF) short_offsets++;
      if (hits != hits_before) hit_resets[reset_at] = hits - hits_before;
    end

    // the sweep must reach every phase
    if (short_offsets != 0)
      fail($sformatf("testbench: %0d of %0d reset offsets missed a CMD_TAIL phase",
                     short_offsets, window));
    note($sformatf({"%0d resets at %0d to %0d cycles after the CMD_TAIL write, %0d ring takes ",
                    "in the grant window"}, steps, FIRST_RESET, FIRST_RESET + window - 1, hits));
    foreach (hit_resets[reset_at])
      note($sformatf("  %0d of them with the reset %0d cycles after the CMD_TAIL write",
                     hit_resets[reset_at], reset_at));

    tb_top.drv.reg_write(0, REG_CPL_TIMEOUT, TIMEOUT);
    tb_top.drv.sync(0);
    use_every_function();
    case_end();
  endtask

  // ==========================================================================
  // Run one case
  // ==========================================================================

  initial begin
    case_select("test_flr_ring_itag");
    window = tb_top.NF + 8;

    // The sweep runs at the shortest timeout, so that the tags it leaves in
    // quarantine are free again within 2,176 cycles. The walks at the end
    // run at TIMEOUT.
    tb_top.start(LATENCY_MIN, LATENCY_MAX, CPL_TIMEOUT_MIN);
    phys = tb_top.drv.alloc_data(64'h40_0000, 64'h10_0000);

    case (case_name)
      "test_flr_ring_itag": test_flr_ring_itag();
      default: fail($sformatf("no case %s", case_name));
    endcase
    tb_top.finish_test();
  end

endmodule
