// ============================================================================
// ebl_tlb_tb.sv : TLB unit testbench
// ============================================================================

module ebl_tlb_tb;
  import ebl_pkg::*;
  import ebl_tlb_ref_pkg::*;

  parameter int TLB_ENTRIES = 64;
  parameter int NF = 33;
  parameter int RANDOM_CYCLES = 30000;
  parameter int WATCHDOG = 400000;

  localparam int DESCS = 1 << DESC_W;
  localparam int WAIT_LIMIT = 2000;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic            clk;
  logic            rst_n;
  longint          cycle;
  logic   [NF-1:0] flr_ack;

  ebl_func_if #(.NF(NF)) func_state ();
  ebl_xlate_if #(.NF(NF)) xlate ();
  ebl_walk_if #(.NF(NF)) walk ();
  ebl_inv_if #(.NF(NF)) inv ();

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  ebl_tlb #(
      .NF         (NF),
      .TLB_ENTRIES(TLB_ENTRIES)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .func   (func_state.unit),
      .flr_ack(flr_ack),
      .xlate  (xlate.tlb),
      .walk   (walk.tlb),
      .inv    (inv.dst)
  );

  ebl_tlb_walk_bfm #(
      .NF(NF)
  ) u_walker (
      .clk    (clk),
      .quiesce(func_state.quiesce),
      .cycle  (cycle),
      .walk   (walk.walker)
  );

  // ==========================================================================
  // Results and failures
  // ==========================================================================

  int               errors;
  int               same_cycle_hits;
  bit               random_on;
  bit               draining;
  logic [VPN_W-1:0] r12_first;
  logic             r12_same_cycle;

  function automatic void fail(string reason);
    errors++;
    $error("%s", reason);
    $display("EBL_TEST_FAIL %s", reason);
    if (errors >= 20) begin
      $finish;
    end
  endfunction

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog");
    $display("EBL_TEST_FAIL watchdog");
    $finish;
  end

  // ==========================================================================
  // Descriptor states seen by the requester
  // ==========================================================================

  typedef enum int {
    D_FREE,
    D_PIPE,
    D_PARKED,
    D_RETRY,
    D_DROPPED
  } desc_state_e;

  typedef struct {
    bit                 valid;
    bit                 killed;
    int                 desc;
    int                 func;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0]   vpn;
    bit                 write;
    xlate_t             expected;
    bit                 epoch;
  } stage_t;

  desc_state_e                     desc_state      [DESCS];
  int                              desc_func       [DESCS];
  logic              [PASID_W-1:0] desc_pasid      [DESCS];
  logic              [  VPN_W-1:0] desc_vpn        [DESCS];
  bit                              desc_write      [DESCS];
  bit                              desc_parked_drop[DESCS];
  ebl_xlate_status_e               first_status    [DESCS];
  ebl_xlate_status_e               final_status    [DESCS];
  ebl_fault_e                      final_fault     [DESCS];
  logic              [  PFN_W-1:0] final_pfn       [DESCS];
  int                              final_lane      [DESCS];
  longint                          final_cycle     [DESCS];
  longint                          retry_at        [DESCS];

  stage_t                          compare_stage;
  stage_t                          select_stage;
  logic              [     NF-1:0] quiesce_seen;
  logic              [     NF-1:0] ack_seen;
  logic              [     NF-1:0] epoch_now;
  bit                              check_room;

  // invalidations take effect on the epoch in the next cycle
  typedef struct {
    longint effective;
    int     func;
  } toggle_t;

  toggle_t toggles[$];

  function automatic void clear_models();
    for (int d = 0; d < DESCS; d++) begin
      desc_state[d]       = D_FREE;
      desc_parked_drop[d] = 0;
    end
    compare_stage.valid = 0;
    select_stage.valid  = 0;
    quiesce_seen        = '0;
    ack_seen            = '0;
    epoch_now           = '0;
    toggles.delete();
    clear_tables();
  endfunction

  function automatic bit permitted(xlate_t entry, bit write);
    return write ? entry.write : entry.read;
  endfunction

  function automatic logic [PFN_W-1:0] frame_of(xlate_t entry, logic [VPN_W-1:0] vpn);
    return entry.pfn | PFN_W'(vpn & ~size_mask(entry.size));
  endfunction

  // ==========================================================================
  // Scoreboard, one observation of every cycle at its closing edge
  // ==========================================================================

  // Parked misses that the unit still holds in this cycle. A wakeup frees
  // its entry in the cycle before the answer, a cancel at the end of its own
  // cycle, and a reset sometime before its acknowledge.
  function automatic void held(output int func_count[NF], output int low, output int high);
    low  = 0;
    high = 0;
    for (int f = 0; f < NF; f++) begin
      func_count[f] = 0;
    end
    for (int d = 0; d < DESCS; d++) begin
      if (desc_state[d] == D_PARKED) begin
        low++;
        high++;
        func_count[desc_func[d]]++;
      end else if (desc_state[d] == D_DROPPED && desc_parked_drop[d]) begin
        high++;
      end
    end
  endfunction

  task automatic observe();
    int     d;
    xlate_t now;
    int     func_count;
    int     counts     [NF];
    int     low;
    int     high;

    sync_tables(cycle);

    // lane 1, later results of parked lookups
    if (xlate.rsp_valid[1]) begin
      d = int'(xlate.rsp_desc[1]);
      if (desc_state[d] == D_DROPPED || func_state.quiesce[desc_func[d]]) begin
        fail($sformatf("lane 1 answers descriptor %0d of a function in reset", d));
      end else if (xlate.cancel_valid && int'(xlate.cancel_desc) == d) begin
        // answered in its cancel cycle, the answer is ignored
        desc_state[d] = D_FREE;
      end else if (desc_state[d] != D_PARKED) begin
        fail($sformatf("lane 1 answers descriptor %0d, which is not parked", d));
      end else begin
        now = lookup(desc_func[d], desc_pasid[d], desc_vpn[d]);
        if (xlate.rsp_epoch[1] !== epoch_now[desc_func[d]]) begin
          fail($sformatf("lane 1 epoch of descriptor %0d", d));
        end
        if (now.fault != FLT_NONE) begin
          if (xlate.rsp_status[1] != XLATE_FAULT || xlate.rsp_fault[1] != now.fault) begin
            fail($sformatf(
                 "lane 1 descriptor %0d: expected fault %s, got %s %s",
                 d,
                 now.fault.name(),
                 xlate.rsp_status[1].name(),
                 xlate.rsp_fault[1].name()
                 ));
          end
        end else if (!permitted(now, desc_write[d])) begin
          if (xlate.rsp_status[1] != XLATE_FAULT
              || xlate.rsp_fault[1] != (desc_write[d] ? FLT_PERM_W : FLT_PERM_R)) begin
            fail($sformatf("lane 1 descriptor %0d: expected a permission fault", d));
          end
        end else if (xlate.rsp_status[1] != XLATE_HIT || xlate.rsp_pfn[1] !== frame_of(
                now, desc_vpn[d]
            ) || xlate.rsp_ns[1] !== now.ns) begin
          fail($sformatf(
               "lane 1 descriptor %0d: expected frame %h, got %s %h",
               d,
               frame_of(
                   now, desc_vpn[d]
               ),
               xlate.rsp_status[1].name(),
               xlate.rsp_pfn[1]
               ));
        end
        final_status[d] = xlate.rsp_status[1];
        final_fault[d]  = xlate.rsp_fault[1];
        final_pfn[d]    = xlate.rsp_pfn[1];
        final_lane[d]   = 1;
        final_cycle[d]  = cycle;
        desc_state[d]   = D_FREE;
      end
    end

    // parked misses held in this cycle
    held(counts, low, high);
    func_count = select_stage.valid ? counts[select_stage.func] : 0;
    for (int f = 0; f < NF; f++) begin
      if (!func_state.quiesce[f] && check_room) begin
        if ((counts[f] >= MISS_CAP || low >= MISS_ENTRIES) && !xlate.miss_full[f]) begin
          fail($sformatf("miss_full[%0d] clear with %0d parked of %0d", f, counts[f], low));
          for (int d = 0; d < DESCS; d++)
          if (desc_state[d] == D_PARKED && desc_func[d] == f) $display("tb parked %0d", d);
          for (int i = 0; i < 16; i++)
          $display(
              "rtl %0d state %0d desc %0d func %0d",
              i,
              u_dut.u_miss.state_q[i],
              u_dut.u_miss.desc_q[i],
              u_dut.u_miss.func_q[i]
          );
        end
        if (counts[f] < MISS_CAP && high < MISS_ENTRIES && xlate.miss_full[f]) begin
          fail($sformatf("miss_full[%0d] set with %0d parked of %0d", f, counts[f], high));
        end
      end
    end

    // lane 0, the lookup of two cycles ago
    if (select_stage.valid && !select_stage.killed && func_state.quiesce[select_stage.func]) begin
      if (xlate.rsp_valid[0]) begin
        fail($sformatf("lane 0 answers descriptor %0d of a function in reset", select_stage.desc));
      end
    end else if (select_stage.valid && !select_stage.killed) begin
      d = select_stage.desc;
      if (!xlate.rsp_valid[0] || int'(xlate.rsp_desc[0]) != d) begin
        fail($sformatf("lane 0 answer missing for descriptor %0d", d));
      end else if (xlate.cancel_valid && int'(xlate.cancel_desc) == d) begin
        // cancelled in its answer cycle, the answer is ignored
      end else if (desc_state[d] == D_DROPPED) begin
        // function in reset
      end else begin
        first_status[d] = xlate.rsp_status[0];
        case (xlate.rsp_status[0])
          XLATE_HIT, XLATE_FAULT: begin
            if (select_stage.expected.fault != FLT_NONE) begin
              fail($sformatf("lane 0 hit for descriptor %0d on a page that faults", d));
            end else if (xlate.rsp_epoch[0] !== select_stage.epoch) begin
              fail($sformatf("lane 0 epoch of descriptor %0d", d));
            end else if (!permitted(select_stage.expected, select_stage.write)) begin
              if (xlate.rsp_status[0] != XLATE_FAULT
                  || xlate.rsp_fault[0] != (select_stage.write ? FLT_PERM_W : FLT_PERM_R)) begin
                fail($sformatf("lane 0 descriptor %0d: expected a permission fault", d));
              end
            end else if (xlate.rsp_status[0] != XLATE_HIT || xlate.rsp_pfn[0] !== frame_of(
                    select_stage.expected, select_stage.vpn
                ) || xlate.rsp_ns[0] !== select_stage.expected.ns) begin
              fail($sformatf(
                   "lane 0 descriptor %0d: expected frame %h, got %s %h",
                   d,
                   frame_of(
                       select_stage.expected, select_stage.vpn
                   ),
                   xlate.rsp_status[0].name(),
                   xlate.rsp_pfn[0]
                   ));
            end
            final_status[d] = xlate.rsp_status[0];
            final_fault[d]  = xlate.rsp_fault[0];
            final_pfn[d]    = xlate.rsp_pfn[0];
            final_lane[d]   = 0;
            final_cycle[d]  = cycle;
            desc_state[d]   = D_FREE;
          end
          XLATE_PARK: begin
            if (check_room && (func_count >= MISS_CAP || low >= MISS_ENTRIES
                               || func_state.quiesce[select_stage.func])) begin
              fail($sformatf("descriptor %0d parked with %0d parked of %0d", d, func_count, low));
            end
            desc_state[d] = D_PARKED;
          end
          default: begin
            if (check_room && func_count < MISS_CAP && high < MISS_ENTRIES
                && !func_state.quiesce[select_stage.func]) begin
              fail($sformatf("descriptor %0d retried with %0d parked of %0d", d, func_count, high));
            end
            desc_state[d] = D_RETRY;
            retry_at[d]   = cycle + longint'($urandom_range(20, 1));
          end
        endcase
      end
    end else if (xlate.rsp_valid[0]) begin
      fail($sformatf("lane 0 answer for descriptor %0d without a lookup", xlate.rsp_desc[0]));
    end

    // advance the lookup pipeline
    select_stage = compare_stage;
    if (select_stage.valid) begin
      select_stage.expected = lookup(select_stage.func, select_stage.pasid, select_stage.vpn);
      select_stage.epoch    = epoch_now[select_stage.func];
      if (xlate.cancel_valid && int'(xlate.cancel_desc) == select_stage.desc) begin
        select_stage.killed = 1;
      end
    end
    compare_stage.valid = 0;
    if (xlate.req_valid) begin
      d = int'(xlate.req_desc);
      if (desc_state[d] != D_FREE && desc_state[d] != D_RETRY) begin
        fail($sformatf("testbench reused live descriptor %0d", d));
      end
      compare_stage.valid  = 1;
      compare_stage.desc   = d;
      compare_stage.func   = int'(xlate.req_func);
      compare_stage.pasid  = xlate.req_pasid;
      compare_stage.vpn    = xlate.req_vpn;
      compare_stage.write  = xlate.req_write;
      compare_stage.killed = xlate.cancel_valid && int'(xlate.cancel_desc) == d;
      desc_func[d]         = compare_stage.func;
      desc_pasid[d]        = compare_stage.pasid;
      desc_vpn[d]          = compare_stage.vpn;
      desc_write[d]        = compare_stage.write;
      desc_state[d]        = D_PIPE;
    end

    // cancel frees the descriptor at the end of its cycle
    if (xlate.cancel_valid) begin
      d = int'(xlate.cancel_desc);
      if (desc_state[d] != D_DROPPED) begin
        desc_state[d] = D_FREE;
      end
    end

    // function reset, the requester drops the function's descriptors
    for (int f = 0; f < NF; f++) begin
      if (func_state.quiesce[f] && !quiesce_seen[f]) begin
        for (int i = 0; i < DESCS; i++) begin
          if (desc_state[i] != D_FREE && desc_func[i] == f) begin
            desc_parked_drop[i] = desc_state[i] == D_PARKED;
            desc_state[i]       = D_DROPPED;
          end
        end
      end
      ack_seen[f] = flr_ack[f];
      if (flr_ack[f]) begin
        for (int i = 0; i < DESCS; i++) begin
          if (desc_state[i] == D_DROPPED && desc_func[i] == f) begin
            desc_state[i]       = D_FREE;
            desc_parked_drop[i] = 0;
          end
        end
      end
    end
    quiesce_seen = func_state.quiesce;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      observe();
    end
  end

  // epoch toggles and the random requester run in the middle of the cycle
  always @(negedge clk) begin
    for (int i = toggles.size() - 1; i >= 0; i--) begin
      if (toggles[i].effective <= cycle) begin
        epoch_now[toggles[i].func] = !epoch_now[toggles[i].func];
        toggles.delete(i);
      end
    end
    inv.epoch = epoch_now;
  end

  // the driven strobes last one cycle
  always @(posedge clk) begin
    xlate.req_valid    <= 1'b0;
    xlate.cancel_valid <= 1'b0;
    inv.valid          <= 1'b0;
  end

  // ==========================================================================
  // Driver tasks, each drives in the middle of the next cycle
  // ==========================================================================

  task automatic reset_unit();
    @(negedge clk);
    rst_n = 1'b0;
    random_on = 0;
    func_state.quiesce = '0;
    repeat (3) @(negedge clk);
    u_walker.clear();
    clear_models();
    u_walker.min_latency = 1;
    u_walker.max_latency = 8;
    u_walker.ready_percent = 100;
    check_room = 1;
    rst_n = 1'b1;
  endtask

  task automatic drive_lookup(int desc, int func, logic [PASID_W-1:0] pasid, logic [VPN_W-1:0] vpn,
                              bit write);
    xlate.req_valid = 1'b1;
    xlate.req_desc  = DESC_W'(desc);
    xlate.req_func  = FUNC_W'(func);
    xlate.req_pasid = pasid;
    xlate.req_vpn   = vpn;
    xlate.req_write = write;
  endtask

  task automatic issue(int desc, int func, logic [PASID_W-1:0] pasid, logic [VPN_W-1:0] vpn,
                       bit write);
    @(negedge clk);
    drive_lookup(desc, func, pasid, vpn, write);
  endtask

  task automatic drive_cancel(int desc);
    xlate.cancel_valid = 1'b1;
    xlate.cancel_desc  = DESC_W'(desc);
  endtask

  // an invalidation, with or without the table change it announces
  task automatic drive_inv(ebl_inv_kind_e kind, int func, logic [PASID_W-1:0] pasid,
                           logic [VPN_W-1:0] vpn, int order, bit with_change);
    toggle_t item;
    inv.valid      = 1'b1;
    inv.kind       = kind;
    inv.func       = FUNC_W'(func);
    inv.pasid      = pasid;
    inv.vpn        = vpn;
    inv.order      = 6'(order);
    item.effective = cycle + 1;
    item.func      = func;
    toggles.push_back(item);
    if (with_change) begin
      schedule_change(cycle + 1, kind, func, pasid, vpn, order);
    end
  endtask

  // waits until the descriptor has its final answer or was told to retry
  task automatic await(int desc);
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while ((desc_state[desc] == D_PIPE || desc_state[desc] == D_PARKED) && waited < WAIT_LIMIT);
    if (waited >= WAIT_LIMIT) begin
      fail($sformatf("no answer for descriptor %0d", desc));
    end
  endtask

  // waits for the lane 0 answer only
  task automatic await_first(int desc);
    do begin
      @(negedge clk);
    end while (desc_state[desc] == D_PIPE);
  endtask

  task automatic wait_walk(int func, logic [PASID_W-1:0] pasid, logic [VPN_W-1:0] vpn);
    int waited;
    waited = 0;
    while (u_walker.pending_for(
        func, pasid, vpn
    ) == 0 && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= WAIT_LIMIT) begin
      fail($sformatf("no walk for page %h", vpn));
    end
  endtask

  task automatic translate(int desc, int func, logic [PASID_W-1:0] pasid, logic [VPN_W-1:0] vpn,
                           bit write);
    issue(desc, func, pasid, vpn, write);
    await(desc);
  endtask

  task automatic expect_first(int desc, ebl_xlate_status_e status, string what);
    if (first_status[desc] != status) begin
      fail($sformatf(
           "%s: lane 0 gave %s, expected %s", what, first_status[desc].name(), status.name()));
    end
  endtask

  // a hit on lane 0 is a translation or a permission fault
  task automatic expect_resident(int desc, bit resident, string what);
    bit hit;
    hit = first_status[desc] == XLATE_HIT || first_status[desc] == XLATE_FAULT;
    if (hit != resident) begin
      fail($sformatf(
           "%s: lane 0 gave %s, expected a %s",
           what,
           first_status[desc].name(),
           resident ? "hit" : "miss"
           ));
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic logic [VPN_W-1:0] region(int index);
    return VPN_W'(index) << REGION_SHIFT;
  endfunction

  function automatic void force_layout(int func, logic [PASID_W-1:0] pasid, int index,
                                       layout_e layout);
    forced[region_key(func, pasid, region(index))] = int'(layout);
  endfunction

  // ==========================================================================
  // Directed tests
  // ==========================================================================

  task automatic banner(string name);
    $display("[%0d] %s", cycle, name);
  endtask

  task automatic test_basic();
    reset_unit();
    force_layout(1, 1, 16, LAYOUT_4K);
    force_layout(1, 1, 17, LAYOUT_2M_RO);
    force_layout(1, 1, 18, LAYOUT_MIXED);
    force_layout(1, 1, 19, LAYOUT_64K);

    translate(1, 1, 1, region(16) + 3, 0);
    expect_first(1, XLATE_PARK, "first lookup");
    translate(2, 1, 1, region(16) + 3, 1);
    expect_resident(2, 1, "second lookup");

    translate(3, 1, 1, region(17) + 40, 0);
    translate(4, 1, 1, region(17) + 41, 1);
    expect_first(4, XLATE_FAULT, "write to a read-only 2 MB page");

    translate(5, 1, 1, region(18) + 256 + 2, 0);
    if (final_status[5] != XLATE_FAULT || final_fault[5] != FLT_PTE_INV) begin
      fail("walk fault not delivered on lane 1");
    end

    translate(6, 1, 1, region(19) + 33, 0);
    translate(7, 1, 1, region(19) + 47, 0);
    expect_resident(7, 1, "other 4 KB page of a 64 KB page");
  endtask

  task automatic test_hit_under_miss();
    reset_unit();
    force_layout(2, 5, 20, LAYOUT_4K);
    for (int i = 0; i < 4; i++) begin
      translate(10 + i, 2, 5, region(20) + VPN_W'(i), 0);
    end
    u_walker.hold = 1;
    issue(20, 2, 5, region(20) + 100, 0);
    for (int i = 0; i < 4; i++) begin
      issue(21 + i, 2, 5, region(20) + VPN_W'(i), 0);
    end
    for (int i = 0; i < 4; i++) begin
      await(21 + i);
      expect_resident(21 + i, 1, "hit under a miss");
    end
    if (desc_state[20] != D_PARKED) begin
      fail("miss not parked while later lookups hit");
    end
    u_walker.hold = 0;
    u_walker.release_page(2, 5, region(20) + 100);
    await(20);
  endtask

  // A second lookup of a page whose walk delivers its result, in each cycle
  // from four before the delivery to four after it.
  task automatic test_r12();
    reset_unit();
    force_layout(3, 7, 24, LAYOUT_4K);
    for (int index = 100; index < 109; index++) begin
      force_layout(3, 7, index, LAYOUT_2M);
    end
    force_layout(3, 7, 26, LAYOUT_MIXED);
    for (int variant = 0; variant < 3; variant++) begin
      for (int offset = -4; offset <= 4; offset++) begin
        logic [VPN_W-1:0] first_vpn;
        logic [VPN_W-1:0] second_vpn;
        int               requests;
        case (variant)
          0: begin
            first_vpn  = region(24) + VPN_W'(offset + 8);
            second_vpn = first_vpn;
          end
          1: begin
            first_vpn  = region(104 + offset) + VPN_W'(20);
            second_vpn = first_vpn + 1;
          end
          default: begin
            first_vpn  = region(26) + 256 + VPN_W'(offset + 8);
            second_vpn = first_vpn;
          end
        endcase
        u_walker.hold = 1;
        issue(30, 3, 7, first_vpn, 0);
        await_first(30);
        wait_walk(3, 7, first_vpn);
        requests  = u_walker.requests;
        r12_first = first_vpn;
        for (int step = 0; step <= 8; step++) begin
          @(posedge clk);
          if (step == 4) begin
            u_walker.release_page(3, 7, first_vpn);
            u_walker.hold = 0;
          end
          @(negedge clk);
          if (step == 4 + offset) begin
            drive_lookup(31, 3, 7, second_vpn, 0);
          end
        end
        await(30);
        await(31);
        if (desc_state[31] != D_FREE || desc_state[30] != D_FREE) begin
          fail($sformatf("R12 offset %0d variant %0d left a lookup unanswered", offset, variant));
        end
        if (variant == 0 && u_walker.requests != requests) begin
          fail($sformatf("R12 offset %0d: the second lookup started its own walk", offset));
        end
        if (final_status[31] != XLATE_HIT && final_status[31] != XLATE_FAULT) begin
          fail($sformatf("R12 offset %0d variant %0d: no translation", offset, variant));
        end
        r12_first = '1;
        idle(4);
      end
    end
    if (same_cycle_hits == 0) begin
      fail("R12 cover point: no miss answered in the cycle of its walk's delivery");
    end
  endtask

  // the lane 0 miss of the second lookup in the cycle of the delivery

  assign r12_same_cycle = rst_n && walk.rsp_valid && walk.rsp_vpn == r12_first
      && xlate.rsp_valid[0] && xlate.rsp_status[0] == XLATE_PARK && xlate.rsp_desc[0] == 8'd31;

  always @(posedge clk) begin
    if (r12_same_cycle) begin
      same_cycle_hits++;
    end
  end

  c_r12_same_cycle :
  cover property (@(posedge clk) r12_same_cycle);

  // replacement order against the reference tree
  task automatic test_plru();
    plru_model             model;
    int                    page_at   [int];
    int                    entry_of  [int];
    int                    next_page;
    logic      [VPN_W-1:0] base;
    reset_unit();
    force_layout(4, 9, 32, LAYOUT_4K);
    force_layout(4, 9, 33, LAYOUT_4K);
    base      = region(32);
    model     = new(TLB_ENTRIES);
    next_page = 0;
    for (int step = 0; step < 5 * TLB_ENTRIES; step++) begin
      int page;
      bit resident;
      int choice;
      choice = $urandom_range(99, 0);
      if (step < TLB_ENTRIES || entry_of.num() == 0 || choice < 25) begin
        page = next_page;
        next_page++;
      end else if (choice < 30) begin
        int keys[$];
        int victim_page;
        foreach (entry_of[p]) keys.push_back(p);
        victim_page = keys[$urandom_range(keys.size()-1, 0)];
        @(negedge clk);
        drive_inv(INV_RANGE, 4, 9, base + VPN_W'(victim_page), 0, 0);
        model.valid[entry_of[victim_page]] = 0;
        page_at.delete(entry_of[victim_page]);
        entry_of.delete(victim_page);
        idle(2);
        continue;
      end else begin
        int keys[$];
        foreach (entry_of[p]) keys.push_back(p);
        page = keys[$urandom_range(keys.size()-1, 0)];
      end
      resident = entry_of.exists(page);
      translate(40, 4, 9, base + VPN_W'(page), 0);
      expect_resident(40, resident, $sformatf("replacement step %0d page %0d", step, page));
      if (resident) begin
        model.touch(entry_of[page]);
      end else begin
        int victim;
        victim = model.victim();
        if (page_at.exists(victim)) begin
          entry_of.delete(page_at[victim]);
        end
        page_at[victim] = page;
        entry_of[page] = victim;
        model.valid[victim] = 1;
        model.touch(victim);
      end
      if (errors > 0) begin
        break;
      end
    end
  endtask

  // every kind of invalidation against 4 KB, 64 KB and 2 MB entries
  typedef struct {
    ebl_inv_kind_e      kind;
    int                 func;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0]   vpn;
    int                 order;
    bit                 with_change;
  } inv_case_t;

  typedef struct {
    int                 func;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0]   vpn;
  } page_t;

  task automatic test_inv_kinds();
    page_t     pages[$];
    inv_case_t cases[$];
    reset_unit();
    for (int func = 1; func <= 2; func++) begin
      for (int pasid = 1; pasid <= 2; pasid++) begin
        force_layout(func, PASID_W'(pasid), 40, LAYOUT_4K);
        force_layout(func, PASID_W'(pasid), 41, LAYOUT_64K);
        force_layout(func, PASID_W'(pasid), 42, LAYOUT_2M);
        pages.push_back('{func, PASID_W'(pasid), region(40) + 0});
        pages.push_back('{func, PASID_W'(pasid), region(40) + 1});
        pages.push_back('{func, PASID_W'(pasid), region(40) + 17});
        pages.push_back('{func, PASID_W'(pasid), region(40) + 300});
        pages.push_back('{func, PASID_W'(pasid), region(41) + 2});
        pages.push_back('{func, PASID_W'(pasid), region(41) + 21});
        pages.push_back('{func, PASID_W'(pasid), region(42) + 5});
      end
    end
    cases.push_back('{INV_FUNC, 1, 0, 0, 0, 0});
    cases.push_back('{INV_PASID, 1, 2, 0, 0, 0});
    cases.push_back('{INV_RANGE, 1, 1, region(40) + 1, 0, 0});
    cases.push_back('{INV_RANGE, 1, 1, region(41) + 16 + 5, 0, 0});
    cases.push_back('{INV_RANGE, 1, 1, region(42) + 100, 0, 0});
    cases.push_back('{INV_RANGE, 1, 1, region(40) + 16, 4, 0});
    cases.push_back('{INV_RANGE, 1, 1, region(41), 4, 1});
    cases.push_back('{INV_RANGE, 1, 1, region(40), 9, 1});
    cases.push_back('{INV_RANGE, 2, 2, region(42), 10, 1});
    cases.push_back('{INV_RANGE, 1, 1, 0, 63, 0});
    cases.push_back('{INV_RANGE, 2, 2, region(40), 2, 1});
    cases.push_back('{INV_PASID, 3, 1, 0, 0, 0});
    cases.push_back('{INV_FUNC, 2, 0, 0, 0, 1});
    foreach (cases[c]) begin
      // every page resident
      foreach (pages[p]) begin
        translate(50, pages[p].func, pages[p].pasid, pages[p].vpn, 0);
      end
      foreach (pages[p]) begin
        translate(50, pages[p].func, pages[p].pasid, pages[p].vpn, 0);
        expect_resident(50, 1, $sformatf("case %0d page %0d resident", c, p));
      end
      @(negedge clk);
      drive_inv(cases[c].kind, cases[c].func, cases[c].pasid, cases[c].vpn, cases[c].order,
                cases[c].with_change);
      idle(2);
      foreach (pages[p]) begin
        bit gone;
        translate(50, pages[p].func, pages[p].pasid, pages[p].vpn, 0);
        // compare with the entry that was cached before the change
        gone = covers(
            cases[c].kind,
            cases[c].func,
            cases[c].pasid,
            cases[c].vpn,
            cases[c].order,
            pages[p].func,
            pages[p].pasid,
            cached_base(
                pages[p]
            ),
            cached_size(
                pages[p])
        );
        expect_resident(50, !gone, $sformatf("invalidation case %0d page %0d", c, p));
      end
    end
  endtask

  // the forced layouts of this test give each page its cached size
  function automatic ebl_page_size_e cached_size(page_t page);
    int index;
    index = int'(page.vpn >> REGION_SHIFT);
    return index == 42 ? PAGE_2M : index == 41 ? PAGE_64K : PAGE_4K;
  endfunction

  function automatic logic [VPN_W-1:0] cached_base(page_t page);
    return page.vpn & size_mask(cached_size(page));
  endfunction

  // An invalidation with a table change in each cycle around the delivery
  // of its page. The scoreboard rejects any use of the old translation, and
  // a walk whose result arrived before the invalidation is not repeated.
  task automatic test_inv_install();
    reset_unit();
    force_layout(5, 3, 44, LAYOUT_4K);
    for (int offset = -2; offset <= 3; offset++) begin
      logic [VPN_W-1:0] vpn;
      int               requests;
      vpn = region(44) + VPN_W'(offset + 10);
      u_walker.hold = 1;
      issue(60, 5, 3, vpn, 0);
      await_first(60);
      wait_walk(5, 3, vpn);
      requests = u_walker.requests;
      for (int step = 0; step <= 4; step++) begin
        @(posedge clk);
        if (step == 2) begin
          u_walker.release_page(5, 3, vpn);
          u_walker.hold = 0;
        end
        @(negedge clk);
        if (step == 2 + offset) begin
          drive_inv(INV_RANGE, 5, 3, vpn, 0, 1);
        end
      end
      await(60);
      if (offset < 0 && u_walker.requests != requests) begin
        fail($sformatf("walk repeated for an invalidation %0d cycles before its delivery", -offset
             ));
      end
      idle(2);
      translate(61, 5, 3, vpn, 0);
      translate(62, 5, 3, vpn, 0);
      expect_resident(62, 1, "page walked again after the invalidation");
    end
  endtask

  task automatic test_cancel();
    reset_unit();
    force_layout(6, 1, 48, LAYOUT_4K);
    u_walker.hold = 1;

    // in the request cycle and in the compare cycle
    issue(70, 6, 1, region(48) + 1, 0);
    drive_cancel(70);
    issue(71, 6, 1, region(48) + 2, 0);
    @(negedge clk);
    drive_cancel(71);
    idle(4);

    // in the answer cycle, then nothing on lane 1
    issue(72, 6, 1, region(48) + 3, 0);
    idle(1);
    @(negedge clk);
    drive_cancel(72);
    idle(2);

    // a parked miss frees its entry
    for (int i = 0; i < MISS_CAP; i++) begin
      issue(73 + i, 6, 1, region(48) + 10 + VPN_W'(i), 0);
    end
    idle(3);
    if (!xlate.miss_full[6]) begin
      fail("miss_full not set at the cap");
    end
    @(negedge clk);
    drive_cancel(73);
    @(negedge clk);
    if (xlate.miss_full[6]) begin
      fail("miss_full still set after a cancel");
    end
    u_walker.hold = 0;
    for (int i = 1; i < MISS_CAP; i++) begin
      await(73 + i);
    end

    // cancel in each cycle around a walk delivery
    for (int offset = -1; offset <= 3; offset++) begin
      u_walker.hold = 1;
      idle(2);
      issue(80, 6, 1, region(48) + 100 + VPN_W'(offset), 0);
      await_first(80);
      wait_walk(6, 1, region(48) + 100 + VPN_W'(offset));
      for (int step = 0; step <= 5; step++) begin
        @(posedge clk);
        if (step == 1) begin
          u_walker.release_page(6, 1, region(48) + 100 + VPN_W'(offset));
        end
        @(negedge clk);
        if (step == 1 + offset) begin
          drive_cancel(80);
        end
      end
      idle(6);
    end
    u_walker.hold = 0;
  endtask

  task automatic test_miss_cap();
    int desc;
    int other;
    int filler;
    int remaining;
    int func;
    reset_unit();
    u_walker.hold = 1;
    desc  = 90;
    other = desc + MISS_CAP + 1;
    for (int f = 1; f <= 6; f++) begin
      force_layout(f, 2, 50, LAYOUT_4K);
    end
    for (int i = 0; i <= MISS_CAP; i++) begin
      issue(desc + i, 1, 2, region(50) + VPN_W'(i), 0);
    end
    issue(other, 2, 2, region(50), 0);
    idle(3);
    for (int i = 0; i < MISS_CAP; i++) begin
      expect_first(desc + i, XLATE_PARK, "below the cap");
    end
    expect_first(desc + MISS_CAP, XLATE_RETRY, "past the cap");
    expect_first(other, XLATE_PARK, "other function at the cap of one");

    // the rest of the buffer, filled by further functions below their caps
    remaining = MISS_ENTRIES - MISS_CAP - 1;
    filler = 110;
    func = 3;
    while (remaining > 0) begin
      for (int i = 0; i < MISS_CAP && remaining > 0; i++) begin
        issue(filler, func, 2, region(50) + VPN_W'(i), 0);
        idle(3);
        expect_first(filler, XLATE_PARK, "filling the buffer");
        filler++;
        remaining--;
      end
      func++;
    end
    issue(filler, func, 2, region(50), 0);
    issue(200, 2, 2, region(50) + 7, 0);
    idle(3);
    expect_first(filler, XLATE_RETRY, "full buffer");
    expect_first(200, XLATE_RETRY, "full buffer, function below its cap");
    if (xlate.miss_full != {NF{1'b1}}) begin
      fail("miss_full not set for every function with the buffer full");
    end
    u_walker.hold = 0;
    idle(200);
    for (int d = 0; d < DESCS; d++) begin
      if (desc_state[d] == D_PARKED) begin
        fail($sformatf("descriptor %0d still parked", d));
      end
      desc_state[d] = desc_state[d] == D_RETRY ? D_FREE : desc_state[d];
    end
    if (xlate.miss_full != '0) begin
      fail("miss_full set with nothing parked");
    end
  endtask

  task automatic test_reset_one();
    reset_unit();
    force_layout(1, 4, 52, LAYOUT_4K);
    force_layout(2, 4, 52, LAYOUT_4K);
    translate(140, 1, 4, region(52) + 1, 0);
    translate(141, 2, 4, region(52) + 1, 0);
    u_walker.hold = 1;
    issue(142, 1, 4, region(52) + 2, 0);
    issue(143, 2, 4, region(52) + 2, 0);
    idle(4);
    @(negedge clk);
    func_state.quiesce[1] = 1'b1;
    while (!flr_ack[1]) begin
      @(negedge clk);
    end
    @(negedge clk);
    func_state.quiesce[1] = 1'b0;
    u_walker.hold = 0;
    await(143);
    translate(144, 2, 4, region(52) + 1, 0);
    expect_resident(144, 1, "other function kept its entry");
    translate(145, 1, 4, region(52) + 1, 0);
    expect_resident(145, 0, "entry of the reset function dropped");
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  int active_funcs[$];
  localparam int HOT = 12;

  logic [VPN_W-1:0] hot     [NF] [HOT];
  int               hot_next[NF];
  int               hot_fill[NF];

  // recently used pages and their neighbours, then any page of four regions
  function automatic logic [VPN_W-1:0] pick_vpn(int func);
    logic [VPN_W-1:0] vpn;
    if (hot_fill[func] > 0 && $urandom_range(99, 0) < 60) begin
      vpn = hot[func][$urandom_range(hot_fill[func]-1, 0)];
      if ($urandom_range(3, 0) == 0) begin
        vpn = vpn + 1;
      end
    end else begin
      vpn = region(64 + $urandom_range(3, 0)) + VPN_W'($urandom_range(511, 0));
    end
    hot[func][hot_next[func]] = vpn;
    hot_next[func] = (hot_next[func] + 1) % HOT;
    if (hot_fill[func] < HOT) begin
      hot_fill[func]++;
    end
    return vpn;
  endfunction

  always @(negedge clk) begin
    if (rst_n && random_on) begin
      random_step();
    end
  end

  task automatic random_step();
    int live[$];
    int retry_ready[$];
    int free[$];

    // function reset, dropped in the cycle after the acknowledge
    for (int f = 0; f < NF; f++) begin
      if (func_state.quiesce[f] && ack_seen[f]) begin
        func_state.quiesce[f] = 1'b0;
      end
    end
    if (!draining && $urandom_range(9999, 0) < 4) begin
      int func;
      func = active_funcs[$urandom_range(active_funcs.size()-1, 0)];
      func_state.quiesce[func] = 1'b1;
    end

    for (int d = 0; d < DESCS; d++) begin
      case (desc_state[d])
        D_FREE: free.push_back(d);
        D_RETRY: begin
          live.push_back(d);
          if (retry_at[d] <= cycle && !func_state.quiesce[desc_func[d]]) begin
            retry_ready.push_back(d);
          end
        end
        D_PIPE, D_PARKED: live.push_back(d);
        default: ;
      endcase
    end

    // cancel
    if (!draining && live.size() > 0 && $urandom_range(99, 0) < 2) begin
      int desc;
      desc = live[$urandom_range(live.size()-1, 0)];
      drive_cancel(desc);
      foreach (retry_ready[i]) begin
        if (retry_ready[i] == desc) begin
          retry_ready.delete(i);
          break;
        end
      end
    end

    // invalidation
    if (!draining && $urandom_range(999, 0) < 6) begin
      int                 func;
      logic [PASID_W-1:0] pasid;
      int                 choice;
      int                 order;
      func   = active_funcs[$urandom_range(active_funcs.size()-1, 0)];
      pasid  = PASID_W'($urandom_range(2, 1));
      choice = $urandom_range(9, 0);
      order  = choice < 5 ? $urandom_range(2, 0) : choice < 8 ? $urandom_range(10, 3) : 63;
      if (choice == 8) begin
        drive_inv(INV_PASID, func, pasid, 0, 0, $urandom_range(1, 0));
      end else if (choice == 9) begin
        drive_inv(INV_FUNC, func, 0, 0, 0, $urandom_range(1, 0));
      end else begin
        drive_inv(INV_RANGE, func, pasid, pick_vpn(func), order, $urandom_range(3, 0) != 0);
      end
    end

    // lookup, a retry first
    if (retry_ready.size() > 0 && $urandom_range(99, 0) < 70) begin
      int desc;
      desc = retry_ready[$urandom_range(retry_ready.size()-1, 0)];
      drive_lookup(desc, desc_func[desc], desc_pasid[desc], desc_vpn[desc], desc_write[desc]);
    end else if (!draining && free.size() > 0 && $urandom_range(99, 0) < 70) begin
      int func;
      int desc;
      func = active_funcs[$urandom_range(active_funcs.size()-1, 0)];
      if (!func_state.quiesce[func] && (!xlate.miss_full[func] || $urandom_range(9, 0) == 0)) begin
        desc = free[$urandom_range(free.size()-1, 0)];
        drive_lookup(desc, func, PASID_W'($urandom_range(2, 1)), pick_vpn(func), $urandom_range(1, 0
                     ));
      end
    end
  endtask

  task automatic start_random();
    active_funcs = '{0, 1, 2, 3, NF - 1};
    for (int f = 0; f < NF; f++) begin
      hot_fill[f] = 0;
      hot_next[f] = 0;
    end
    u_walker.min_latency = 1;
    u_walker.max_latency = 30;
    u_walker.ready_percent = 80;
    draining = 0;
  endtask

  // Random traffic, with a reset of the unit in the middle of it and a
  // lookup in the first cycle after that reset.
  task automatic test_random();
    reset_unit();
    start_random();
    random_on = 1;
    repeat (RANDOM_CYCLES / 2) @(negedge clk);
    reset_unit();
    start_random();
    force_layout(0, 1, 64, LAYOUT_4K);
    drive_lookup(0, 0, 1, region(64), 0);
    @(negedge clk);
    random_on = 1;
    repeat (RANDOM_CYCLES / 2) @(negedge clk);
    draining = 1;
    for (int waited = 0; waited < 5000; waited++) begin
      bit busy;
      @(negedge clk);
      busy = func_state.quiesce != '0;
      for (int d = 0; d < DESCS; d++) begin
        busy |= desc_state[d] != D_FREE;
      end
      if (!busy) begin
        break;
      end
    end
    random_on = 0;
    for (int d = 0; d < DESCS; d++) begin
      if (desc_state[d] != D_FREE) begin
        fail($sformatf("descriptor %0d left in state %s after the drain", d, desc_state[d].name()));
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors               = 0;
    cycle                = 0;
    random_on            = 0;
    draining             = 0;
    check_room           = 1;
    rst_n                = 1'b0;
    same_cycle_hits      = 0;
    r12_first            = '1;
    func_state.link_up   = 1'b1;
    func_state.bme       = '1;
    func_state.mps       = '0;
    func_state.mrrs      = '0;
    func_state.msix_en   = '0;
    func_state.msix_mask = '0;
    func_state.rid       = '0;
    func_state.quiesce   = '0;
    xlate.req_valid      = 1'b0;
    xlate.cancel_valid   = 1'b0;
    inv.valid            = 1'b0;
    inv.epoch            = '0;
    clear_models();

    banner("basic");
    test_basic();
    banner("hit_under_miss");
    test_hit_under_miss();
    banner("r12");
    test_r12();
    banner("plru");
    test_plru();
    banner("inv_kinds");
    test_inv_kinds();
    banner("inv_install");
    test_inv_install();
    banner("cancel");
    test_cancel();
    banner("miss_cap");
    test_miss_cap();
    banner("reset_one");
    test_reset_one();
    banner("random");
    test_random();

    idle(10);
    if (u_dut.u_tlb_chk.failures != 0) begin
      fail($sformatf("%0d checker assertions failed", u_dut.u_tlb_chk.failures));
    end
    if (errors == 0) begin
      $display("EBL_TEST_PASS TLB_ENTRIES=%0d", TLB_ENTRIES);
    end
    $finish;
  end

endmodule
