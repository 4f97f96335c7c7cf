// ============================================================================
// ebl_linkdown.sv : link down with held TLPs, credits and first cycles
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam bit [31:0] TIMEOUT       = 32'h0000_2000;
  localparam int        PASID         = 1;
  localparam int        BAD_PASID     = 12;
  localparam int        PASID_ENTRIES = 8;
  localparam addr_t     WINDOW        = 64'h4_0000;
  localparam addr_t     WRITE_OFF     = 64'h2_0000;
  localparam addr_t     COLD_OFF      = 64'h3_0000;
  localparam addr_t     CHECK_OFF     = 64'h3_8000;
  localparam addr_t     GOOD_OFF      = 64'h3_C000;
  localparam int        FLT_VECTOR    = 2;
  localparam int        MSI_VECTOR    = 1;
  localparam int        WAIT_VECTOR   = 3;
  localparam int        HELD_CREDITS  = 8;

  // one source of held TLPs a function
  localparam int F_READ    = 1;
  localparam int F_WRITE   = 2;
  localparam int F_MSI     = 3;
  localparam int F_FAULT   = 4;
  localparam int F_WALK    = 5;
  localparam int F_RING    = 6;
  localparam int F_FILL    = 7;
  localparam int F_FILL_NP = 8;

  addr_t     base[MAX_FUNCS];
  int        serial;
  longint    up_cycle;
  bit [31:0] host_data[MAX_FUNCS];
  int        host_status[MAX_FUNCS];

  `include "ebl_case_common.svh"

  // ==========================================================================
  // Transmit side while the link is down
  // ==========================================================================

  // transmit TLP in progress
  bit     tx_open;
  longint link_low_beats;
  bit     link_was_up = 1'b1;

  always @(posedge tb_top.clk) begin
    if (!tb_top.rst_n) begin
      tx_open = 0;
    end else begin
      if (!link_was_up && tb_top.link_up && tx_open)
        fail("a TLP started before the link went down is still open when it comes up");
      if (tb_top.tx_valid && tb_top.tx_ready) begin
        if (!tb_top.link_up) link_low_beats++;
        for (int s = 0; s < SEGS; s++) begin
          if (tb_top.tx_sop[s]) tx_open = 1;
          if (tb_top.tx_eop[s]) tx_open = 0;
        end
      end
      link_was_up = tb_top.link_up;
    end
  end

  // later TLPs of func into a range
  function automatic int tlps_to(longint first, int func, addr_t low, addr_t high, bit write);
    int count;
    count = 0;
    foreach (tx_log[i]) begin
      addr_t at;
      if (tx_log[i].seq < first || tx_log[i].is_cpl()) continue;
      if (rid_func(tx_log[i].requester) != func || tx_log[i].is_mwr() != write) continue;
      at = {tx_log[i].addr[63:2], 2'b00};
      if (at >= low && at < high) count++;
    end
    return count;
  endfunction

  // ==========================================================================
  // Functions
  // ==========================================================================

  task automatic setup(int f);
    tb_top.drv.pasid_table[f] = 0;
    tb_top.drv.roots.delete(tb_top.drv.root_key(f, PASID));
    tb_top.drv.setup_identity(f, PASID, base[f], WINDOW, PASID_ENTRIES);
    for (int v = 0; v < 4; v++) tb_top.drv.msix_setup(f, v);
    tb_top.drv.fault_ring_setup(f, 64, 1, FLT_VECTOR);
    tb_top.drv.cmd_ring_setup(f, 64);
    tb_top.drv.sync(f);
  endtask

  // The reset value of PASID_BASE is 0, so PASID 0 of every function is
  // served from a table at host address 0 until the registers are written.
  // The driver places one there and maps each function's window through it.
  addr_t reset_root;

  function automatic void reset_table(int funcs[$]);
    if (reset_root == 0) reset_root = tb_top.drv.alloc_table(4096);
    host.write64(0, reset_root | 64'h1);
    foreach (funcs[i]) begin
      tb_top.drv.roots[tb_top.drv.root_key(funcs[i], 0)] = reset_root;
      tb_top.drv.map_identity(funcs[i], 0, base[funcs[i]], WINDOW);
    end
  endfunction

  // a read and a write that must both end OKAY
  task automatic serve_check(int f, string what);
    ebl_axi_req rd;
    ebl_axi_req wr;
    rd = tb_top.dma.read(8 * f, base[f] + 64'h200, 2, f, PASID);
    wr = tb_top.dma.write(8 * f + 1, base[f] + CHECK_OFF + addr_t'(serial % 16) * 512, 1, f,
                          PASID, -1, serial);
    serial++;
    tb_top.dma.wait_done(rd);
    tb_top.dma.wait_done(wr);
    if (!all_resp(rd, AXI_OKAY) || !all_resp(wr, AXI_OKAY))
      fail($sformatf("%s: function %0d not served again (read %0d write %0d)", what, f,
                     rd.resp.size() ? rd.resp[0] : -1, wr.resp.size() ? wr.resp[0] : -1));
  endtask

  // function service after link up
  task automatic serve_all(int f, string what);
    longint     took;
    bit [31:0]  value;
    ebl_axi_req bad;
    serve_check(f, what);
    tb_top.irq.raise(f, MSI_VECTOR);
    bad = tb_top.dma.read(8 * f + 2, base[f], 0, f, BAD_PASID);
    expect_msi(f, FLT_VECTOR);
    tb_top.dma.wait_done(bad);
    value = 32'h11D0_0000 | (f << 8) | (serial++ % 256);
    tb_top.drv.inv_func(f);
    tb_top.drv.cmd_wait(f, value, 1, WAIT_VECTOR);
    tb_top.drv.wait_status_is(f, value, took);
    tb_top.irq.wait_sent();
  endtask

  task automatic serve_every(int funcs[$], string what);
    foreach (funcs[i])
      fork
        automatic int g = funcs[i];
        serve_all(g, what);
      join_none
    wait fork;
  endtask

  // ==========================================================================
  // Link down and up
  // ==========================================================================

  // The model resets each function alone, because the global registers keep
  // their values.
  task automatic link_down();
    allow_errors(-1);
    drop_events_of(-1);
    for (int f = 0; f < tb_top.NF; f++) reset_registers(f);
    tb_top.ctl.set_link(0);
    note("link down");
  endtask

  task automatic link_up(int funcs[$]);
    longint took;
    tb_top.ctl.wait_link_resets(took);
    note($sformatf("link-down resets took %0d cycles", took));
    foreach (funcs[i]) tb_top.drv.forget_function(funcs[i]);
    tb_top.idle(200);
    tb_top.ctl.set_link(1);
    note("link up");
  endtask

  function automatic bit credits_out(int fc_class);
    return !credit_fits(tb_top.ctl.hdr_limit[fc_class], tb_top.ctl.hdr_used[fc_class] + 1,
                        FC_HDR_W);
  endfunction

  // ==========================================================================
  // Every source holds a TLP at link down
  // ==========================================================================

  // The controller holds the TLPs either with tx_ready low or by returning no
  // credits. Each source then gets one TLP prepared that cannot leave.
  task automatic held_sources(bit by_credits);
    int          funcs[$];
    ebl_axi_req  warm[$];
    ebl_axi_req  rd;
    ebl_axi_req  wr;
    ebl_axi_req  flt;
    ebl_axi_req  walk;
    ebl_axi_req  fillers[$];
    ebl_axi_req  lost[$];
    longint      sent;
    longint      mark;

    funcs = '{F_READ, F_WRITE, F_MSI, F_FAULT, F_WALK, F_RING, F_FILL, F_FILL_NP};
    foreach (funcs[i]) setup(funcs[i]);
    allow_event(ERR_CPL_UNEXPECT);

    // translations of the held read and write and of the fillers are cached
    // first, so that no filler waits for a walk
    warm.push_back(tb_top.dma.read(8 * F_READ, base[F_READ] + 64'h100, 0, F_READ, PASID));
    warm.push_back(tb_top.dma.write(8 * F_WRITE, base[F_WRITE] + WRITE_OFF, 0, F_WRITE, PASID,
                                    -1, 1));
    warm.push_back(tb_top.dma.read(8 * F_FILL_NP, base[F_FILL_NP], 0, F_FILL_NP, PASID));
    warm.push_back(tb_top.dma.write(8 * F_FILL, base[F_FILL] + WRITE_OFF + 64'hF00, 0, F_FILL,
                                    PASID, -1, 3));
    foreach (warm[i]) tb_top.dma.wait_done(warm[i]);
    tb_top.idle(300);

    // reads and writes of two other functions use up the header credits
    if (by_credits) begin
      tb_top.ctl.hold_returns[FC_POSTED]    = 1;
      tb_top.ctl.hold_returns[FC_NONPOSTED] = 1;
      for (int i = 0; i < 2 * HELD_CREDITS; i++) begin
        fillers.push_back(tb_top.dma.read(8 * F_FILL_NP + i % 4,
                                          base[F_FILL_NP] + addr_t'(i) * 256, 0, F_FILL_NP,
                                          PASID));
        fillers.push_back(tb_top.dma.write(8 * F_FILL + 4 + i % 4,
                                           base[F_FILL] + WRITE_OFF + addr_t'(i) * 256, 0, F_FILL,
                                           PASID, 64, 100 + i));
      end
      for (int i = 0; i < 5000 && !(credits_out(FC_POSTED) && credits_out(FC_NONPOSTED)); i++)
        @(posedge tb_top.clk);
      for (int c = 0; c < 2; c++)
        if (!credits_out(c))
          fail($sformatf("testbench: header credits of class %0d not used up (limit %0d used %0d)",
                         c, tb_top.ctl.hdr_limit[c], tb_top.ctl.hdr_used[c]));
    end else begin
      tb_top.ctl.tx_hold = 1'b1;
      tb_top.idle(50);
    end
    sent = tb_top.ctl.tx_tlps;

    rd   = tb_top.dma.read(8 * F_READ + 1, base[F_READ] + 64'h180, 3, F_READ, PASID);
    wr   = tb_top.dma.write(8 * F_WRITE + 1, base[F_WRITE] + WRITE_OFF + 64'h80, 1, F_WRITE,
                            PASID, -1, 2);
    flt  = tb_top.dma.read(8 * F_FAULT, base[F_FAULT], 0, F_FAULT, BAD_PASID);
    walk = tb_top.dma.read(8 * F_WALK, base[F_WALK] + COLD_OFF, 0, F_WALK, PASID);
    tb_top.irq.raise(F_MSI, MSI_VECTOR);
    tb_top.drv.inv_func(F_RING);
    tb_top.idle(2000);

    if (!by_credits && tb_top.ctl.tx_tlps != sent)
      fail($sformatf("%0d TLPs sent with tx_ready low", tb_top.ctl.tx_tlps - sent));
    if (!flt.done || !all_resp(flt, AXI_SLVERR))
      fail("the PASID-range read was not answered SLVERR before the link went down");
    if (rd.done || wr.done || walk.done)
      fail($sformatf("testbench: a held request ended before the link went down (%0b %0b %0b)",
                     rd.done, wr.done, walk.done));
    if (tb_top.irq.queue.size() != 0) fail("testbench: interrupt request not taken");

    // untaken requests end in error
    lost = '{rd, wr, walk};
    foreach (lost[i]) begin
      lost[i].exp_error = 1;
      lost[i].why       = "prepared and not taken at link down";
    end
    mark = tx_seq;
    link_down();
    tb_top.idle(20);

    // the controller takes beats again while the link is still down
    tb_top.ctl.tx_hold                    = 1'b0;
    tb_top.ctl.hold_returns[FC_POSTED]    = 0;
    tb_top.ctl.hold_returns[FC_NONPOSTED] = 0;
    link_up(funcs);

    foreach (lost[i]) begin
      tb_top.dma.wait_done(lost[i]);
      if (lost[i].resp.size() != (lost[i].write ? 1 : lost[i].len + 1))
        fail($sformatf("%s: %0d responses", lost[i].sprint(), lost[i].resp.size()));
    end
    foreach (fillers[i]) tb_top.dma.wait_done(fillers[i]);
    tb_top.idle(2000);

    // no old work after link down
    if (tlps_to(mark, F_MSI, MSI_BASE, MSI_BASE + 64'h1_0000, 1) != 0)
      fail("MSI-X message of a request taken before the link down sent after it");
    if (tlps_to(mark, F_FAULT, tb_top.drv.flt_base[F_FAULT],
                tb_top.drv.flt_base[F_FAULT] + 64 * FLT_BYTES, 1) != 0)
      fail("fault record prepared before the link down sent after it");
    if (tlps_to(mark, F_WALK, TABLE_BASE, TABLE_END, 0) != 0)
      fail("table-walk read prepared before the link down sent after it");
    if (tlps_to(mark, F_RING, RING_BASE, RING_END, 0) != 0)
      fail("command-ring read prepared before the link down sent after it");
    if (tlps_to(mark, F_READ, DATA_BASE, TABLE_BASE, 0) != 0)
      fail("DMA read prepared before the link down sent after it");
    if (tlps_to(mark, F_WRITE, DATA_BASE, TABLE_BASE, 1) != 0)
      fail("DMA write prepared before the link down sent after it");

    // served again
    foreach (funcs[i]) setup(funcs[i]);
    serve_every(funcs, "after link up");
    note($sformatf("%0d beats taken while the link was down", link_low_beats));
  endtask

  // ==========================================================================
  // Smaller credit limits loaded at a link down while TLPs are ready
  // ==========================================================================

  // window reads and slotted writes
  task automatic traffic(int funcs[$], int count, int max_len, bit irqs);
    for (int i = 0; i < count; i++) begin
      int f;
      f = funcs[i % funcs.size()];
      if (i % 2 == 0)
        void'(tb_top.dma.read(8 * f + i % 4, base[f] + addr_t'(i % 32) * 1024 + 64'h40,
                              $urandom_range(max_len, 0), f, PASID));
      else
        void'(tb_top.dma.write(8 * f + 4 + i % 4, base[f] + WRITE_OFF + addr_t'(serial % 64) * 1024,
                               $urandom_range(max_len, 0), f, PASID, -1, serial++));
      if (irqs && i < funcs.size()) tb_top.irq.raise(f, MSI_VECTOR);
    end
  endtask

  // No request is offered while the link is down. One already on the
  // channel is taken first, and requests not yet offered are withdrawn.
  task automatic hold_all(int funcs[$]);
    longint begun;
    begun = cycle;
    foreach (funcs[i]) tb_top.dma.hold_func[funcs[i]] = 1;
    while ((tb_top.dma.ar_cur != null || tb_top.dma.aw_cur != null) && cycle - begun < 5000)
      @(posedge tb_top.clk);
    if (tb_top.dma.ar_cur != null || tb_top.dma.aw_cur != null)
      fail("testbench: a DMA request still offered before the link down");
    for (int i = 0; i < tb_top.dma.ar_queue.size(); i++) begin
      tb_top.dma.ar_queue[i].done = 1;
      tb_top.dma.completed++;
      tb_top.dma.ar_queue.delete(i);
      i--;
    end
    for (int i = 0; i < tb_top.dma.aw_queue.size(); i++) begin
      tb_top.dma.aw_queue[i].done = 1;
      tb_top.dma.completed++;
      tb_top.dma.aw_queue.delete(i);
      i--;
    end
  endtask

  function automatic void release_all(int funcs[$]);
    foreach (funcs[i]) tb_top.dma.hold_func[funcs[i]] = 0;
  endfunction

  task automatic new_credits();
    int funcs[$];
    funcs = '{0, 1, 2, 3};
    foreach (funcs[i]) setup(funcs[i]);
    allow_event(ERR_CPL_UNEXPECT);

    for (int round = 0; round < 2; round++) begin
      longint sent_before;

      // TLPs of every source are ready when the link goes down, either held
      // by tx_ready or in mid-traffic
      if (round % 2 == 0) tb_top.ctl.tx_hold = 1'b1;
      traffic(funcs, 48, 3, 1);
      foreach (funcs[i]) tb_top.drv.inv_func(funcs[i]);
      tb_top.idle(round % 2 == 0 ? 600 : $urandom_range(900, 300));
      tb_top.irq.wait_sent();
      hold_all(funcs);
      link_down();

      // the controller loads much smaller limits and takes beats at once
      tb_top.ctl.set_credits(FC_POSTED, 1 + round, 32, 0);
      tb_top.ctl.set_credits(FC_NONPOSTED, 1 + round, 1 + round, 0);
      if (round == 1) tb_top.ctl.set_credits(FC_COMPLETION, 1, 2, 0);
      tb_top.ctl.tx_hold = 1'b0;
      note($sformatf("round %0d: credits P %0d/%0d NP %0d/%0d", round,
                     tb_top.ctl.hdr_advert[FC_POSTED], tb_top.ctl.data_advert[FC_POSTED],
                     tb_top.ctl.hdr_advert[FC_NONPOSTED], tb_top.ctl.data_advert[FC_NONPOSTED]));
      link_up(funcs);
      tb_top.dma.wait_idle();
      release_all(funcs);

      // every TLP after link up is judged against the new limits
      sent_before = tb_top.ctl.tx_tlps;
      foreach (funcs[i]) setup(funcs[i]);
      traffic(funcs, 64, 7, 0);
      tb_top.dma.wait_idle();
      foreach (funcs[i]) serve_check(funcs[i], "after the credits changed");
      if (tb_top.ctl.tx_tlps - sent_before < 64)
        fail($sformatf("only %0d TLPs after link up", tb_top.ctl.tx_tlps - sent_before));
    end
  endtask

  // ==========================================================================
  // Requests in the first cycle after the link comes up
  // ==========================================================================

  // Requests queued while the link is down are offered from the edge before
  // link_up rises, so the block first samples them with link_up high. A
  // delay above 0 offers them that many cycles later.
  task automatic release_at_link_up(int funcs[$], int delay);
    @(negedge tb_top.clk);
    if (delay == 0) release_all(funcs);
    tb_top.ctl.set_link(1);
    up_cycle = cycle + 1;
    note("link up");
    if (delay == 0) return;
    repeat (delay - 1) @(negedge tb_top.clk);
    release_all(funcs);
  endtask

  // The functions' registers are at reset when the link comes up, so the
  // requests go through PASID 0 of the table at address 0.
  task automatic down_to_reset(int funcs[$], int good[$]);
    longint took;
    hold_all(funcs);
    link_down();
    tb_top.ctl.wait_link_resets(took);
    note($sformatf("link-down resets took %0d cycles", took));
    foreach (funcs[i]) tb_top.drv.forget_function(funcs[i]);
    reset_table(good);
    tb_top.idle(200);
  endtask

  task automatic first_cycle();
    int         funcs[$];
    int         all[$];
    ebl_axi_req rd;
    ebl_axi_req wr;
    bit [31:0]  size;

    funcs = '{1, 2};
    all   = '{0, 1, 2};
    foreach (all[i]) setup(all[i]);
    allow_event(ERR_CPL_UNEXPECT);
    traffic(all, 64, 7, 1);
    tb_top.idle(800);
    tb_top.irq.wait_sent();
    down_to_reset(all, funcs);

    // a read, a write and host requests wait for the link
    tb_top.dma.pick_pct = 100;
    honour_avail = 0;
    rd = tb_top.dma.read(8 * funcs[0] + 7, base[funcs[0]] + 64'h340, 2, funcs[0], 0);
    wr = tb_top.dma.write(8 * funcs[1] + 7, base[funcs[1]] + GOOD_OFF + 64'h40, 1, funcs[1], 0,
                          -1, 77);
    fork
      tb_top.drv.mmio_read(funcs[0], 0, int'(REG_FUNC_ID), host_data[0], host_status[0]);
    join_none
    tb_top.drv.reg_write(funcs[1], REG_PASID_SIZE, 32'h3);
    release_at_link_up(all, 0);
    tb_top.dma.wait_done(rd);
    tb_top.dma.wait_done(wr);
    wait fork;
    tb_top.drv.reg_read(funcs[1], REG_PASID_SIZE, size);
    tb_top.dma.wait_idle();
    honour_avail = 1;
    tb_top.dma.pick_pct = 90;

    note($sformatf("first read taken %0d cycles after link up, write %0d",
                   rd.accept_cycle - up_cycle, wr.accept_cycle - up_cycle));
    if (rd.accept_cycle - up_cycle > 8 || wr.accept_cycle - up_cycle > 8)
      fail("a request offered in the first cycle after link up was not taken within 8 cycles");
    if (!all_resp(rd, AXI_OKAY) || !all_resp(wr, AXI_OKAY))
      fail("first read or write after link up not answered OKAY");
    if (host_status[0] != CPL_SC || host_data[0][FUNC_W-1:0] != funcs[0])
      fail($sformatf("first host read after link up: status %0d data %h", host_status[0],
                     host_data[0]));
    if (size[4:0] != 5'd3)
      fail($sformatf("PASID_SIZE written in the first cycles after link up reads %h", size));

    foreach (all[i]) setup(all[i]);
    serve_every(all, "after the first-cycle requests");
  endtask

  // ==========================================================================
  // Write burst that faults on the PASID range just after link up
  // ==========================================================================

  // The writes of one function on a PASID beyond the reset PASID_SIZE reach
  // the block back to back in the first cycles after link up, beside good
  // reads and writes of other functions and host reads of all three.
  task automatic wr_pick();
    int         funcs[$];
    int         others[$];
    int         writer;
    ebl_axi_req burst[$];
    ebl_axi_req good[$];

    writer = 1;
    others = '{2, 3};
    funcs  = '{1, 2, 3};
    foreach (funcs[i]) setup(funcs[i]);
    allow_event(ERR_CPL_UNEXPECT);

    for (int round = 0; round < 4; round++) begin
      traffic(funcs, 32, 7, round % 2);
      tb_top.idle($urandom_range(600, 100));
      tb_top.irq.wait_sent();
      down_to_reset(funcs, others);

      tb_top.dma.pick_pct = 100;
      honour_avail = 0;
      burst.delete();
      good.delete();
      for (int i = 0; i < 16; i++) begin
        burst.push_back(tb_top.dma.write(8 * writer + i % 8,
                                         base[writer] + WRITE_OFF + addr_t'(i) * 512,
                                         $urandom_range(3, 0), writer, BAD_PASID, -1, serial++));
        if (i % 4 == 1) begin
          int f;
          f = others[(i / 4) % 2];
          good.push_back(tb_top.dma.read(8 * f + i % 4, base[f] + addr_t'(i) * 256, 1, f, 0));
          good.push_back(tb_top.dma.write(8 * f + 4 + i % 4,
                                          base[f] + GOOD_OFF + addr_t'(serial % 32) * 128, 0, f,
                                          0, -1, serial++));
        end
      end
      foreach (funcs[i])
        fork
          automatic int g = funcs[i];
          tb_top.drv.mmio_read(g, 0, int'(REG_FUNC_ID), host_data[g], host_status[g]);
        join_none
      release_at_link_up(funcs, round % 4);
      foreach (burst[i]) tb_top.dma.wait_done(burst[i]);
      foreach (good[i]) tb_top.dma.wait_done(good[i]);
      wait fork;
      honour_avail = 1;
      tb_top.dma.pick_pct = 90;

      foreach (burst[i])
        if (!all_resp(burst[i], AXI_SLVERR))
          fail($sformatf("round %0d: PASID-range %s not answered SLVERR", round,
                         burst[i].sprint()));
      foreach (good[i])
        if (!all_resp(good[i], AXI_OKAY))
          fail($sformatf("round %0d: %s beside the burst not answered OKAY", round,
                         good[i].sprint()));
      foreach (funcs[i])
        if (host_status[funcs[i]] != CPL_SC || host_data[funcs[i]][FUNC_W-1:0] != funcs[i])
          fail($sformatf("round %0d: host read of function %0d answered %0d data %h", round,
                         funcs[i], host_status[funcs[i]], host_data[funcs[i]]));
      tb_top.dma.wait_idle();
      foreach (funcs[i]) setup(funcs[i]);
    end
    serve_every(funcs, "after the write bursts");
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    tb_top.test_name = "linkdown";
    case_name = "held_ready";
    void'($value$plusargs("case=%s", case_name));

    // few header credits, so that a handful of TLPs uses them up
    if (case_name == "held_credits") begin
      tb_top.ctl.set_credits(FC_POSTED, HELD_CREDITS, 512, 0);
      tb_top.ctl.set_credits(FC_NONPOSTED, HELD_CREDITS, 64, 0);
    end
    tb_top.start(100, 300, TIMEOUT);
    for (int f = 0; f < tb_top.NF && f <= F_FILL_NP; f++) base[f] = tb_top.drv.alloc_data(WINDOW);
    case_begin(case_name);
    case (case_name)
      "held_ready":   held_sources(0);
      "held_credits": held_sources(1);
      "new_credits":  new_credits();
      "first_cycle":  first_cycle();
      "wr_pick":      wr_pick();
      default: fail($sformatf("no case %s", case_name));
    endcase
    case_end();
    tb_top.finish_test();
  end

endmodule
