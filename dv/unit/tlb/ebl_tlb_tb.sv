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

  `include "ebl_tlb_scoreboard.svh"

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

  `include "ebl_tlb_directed.svh"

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
