// ============================================================================
// ebl_xlate_tb.sv : TLB, context cache and walker against host tables
// ============================================================================

module ebl_xlate_tb;
  import ebl_pkg::*;

  parameter int NF = 33;
  parameter int RTT = 40;
  parameter int SEQ_PAGES = 0;
  parameter int RANDOM_STEPS = 3000;
  parameter int RTT_JITTER = RTT / 4;
  parameter int SCATTER = 0;
  parameter bit PREFETCH_CAP_CASE = 0;

  logic   clk = 0;
  logic   rst_n = 0;
  longint cycle = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Units under test
  // ==========================================================================

  ebl_func_if #(.NF(NF)) func_state ();
  ebl_xlate_if #(.NF(NF)) xlate ();
  ebl_walk_if #(.NF(NF)) walk ();
  ebl_ctx_if ctx ();
  ebl_inv_if #(.NF(NF)) inv ();
  ebl_itag_if #(.NF(NF)) itag ();
  ebl_icpl_if icpl ();
  ebl_tx_src_if #(.NF(NF)) tx ();
  ebl_reg_if regs ();
  logic [NF-1:0] ack_tlb;
  logic [NF-1:0] ack_ctx;
  logic [NF-1:0] ack_walk;

  ebl_tlb #(
      .NF(NF),
      .TLB_ENTRIES(64)
  ) u_tlb (
      .clk(clk),
      .rst_n(rst_n),
      .func(func_state.unit),
      .flr_ack(ack_tlb),
      .xlate(xlate.tlb),
      .walk(walk.tlb),
      .inv(inv.dst)
  );
  ebl_ctx_cache #(
      .NF(NF)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .func(func_state.unit),
      .flr_ack(ack_ctx),
      .ctx(ctx.cache),
      .inv(inv.dst)
  );
  ebl_walker #(
      .NF(NF)
  ) u_walker (
      .clk(clk),
      .rst_n(rst_n),
      .func(func_state.unit),
      .flr_ack(ack_walk),
      .regs(regs.dev),
      .walk(walk.walker),
      .ctx(ctx.walker),
      .itag(itag.user),
      .icpl(icpl.dst),
      .tx(tx.src),
      .inv(inv.dst)
  );

  int errors = 0;

  task automatic fail(string message);
    errors++;
    $display("EBL_TEST_FAIL [%0d] %s", cycle, message);
    $error("%s", message);
    if (errors > 10) $finish;
  endtask

  `include "ebl_xlate_host.svh"

  // ==========================================================================
  // Register writes
  // ==========================================================================

  task automatic reg_write(int f, logic [REG_ADDR_W-1:0] address, logic [31:0] data);
    @(negedge clk);
    regs.req_valid = 1;
    regs.req_write = 1;
    regs.req_func = FUNC_W'(f);
    regs.req_addr = address;
    regs.req_wdata = data;
    regs.req_be = 4'hF;
    @(negedge clk);
    regs.req_valid = 0;
    @(negedge clk);
  endtask

  // ==========================================================================
  // Requester
  // ==========================================================================

  typedef struct {
    int f;
    int pasid;
    longint vpn;
    bit write;
    longint issued;
  } req_t;

  req_t live[int];
  int answered = 0;
  longint last_answer = 0;

  task automatic lookup(int d, int f, int pasid, longint vpn, bit write);
    @(negedge clk);
    xlate.req_valid = 1;
    xlate.req_desc = DESC_W'(d);
    xlate.req_func = FUNC_W'(f);
    xlate.req_pasid = PASID_W'(pasid);
    xlate.req_vpn = VPN_W'(vpn);
    xlate.req_write = write;
    live[d] = '{f, pasid, vpn, write, cycle};
    @(negedge clk);
    xlate.req_valid = 0;
  endtask

  bit unchecked[int];
  ebl_fault_e expect_fault[int];

  task automatic check(int d, ebl_xlate_status_e status, logic [PFN_W-1:0] pfn, ebl_fault_e fault);
    automatic ref_t expected = ref_walk(live[d].f, live[d].pasid, live[d].vpn, live[d].write);
    if (unchecked.exists(d)) begin
      unchecked.delete(d);
    end else if (expect_fault.exists(d)) begin
      if (status != XLATE_FAULT || fault != expect_fault[d])
        fail($sformatf(
             "desc %0d vpn %h: expected fault %s got %s %s",
             d,
             live[d].vpn,
             expect_fault[d].name(),
             status.name(),
             fault.name()
             ));
      expect_fault.delete(d);
    end else if (expected.fault != FLT_NONE) begin
      if (status != XLATE_FAULT || fault != expected.fault)
        fail($sformatf(
             "desc %0d vpn %h: expected fault %s got %s %s",
             d,
             live[d].vpn,
             expected.fault.name(),
             status.name(),
             fault.name()
             ));
    end else if (status != XLATE_HIT || pfn != expected.pfn) begin
      fail($sformatf(
           "desc %0d vpn %h: expected pfn %h got %s %h %s",
           d,
           live[d].vpn,
           expected.pfn,
           status.name(),
           pfn,
           fault.name()
           ));
    end
    live.delete(d);
    answered++;
    last_answer = cycle;
  endtask

  bit retry[int];
  bit lane0_hit[int];
  longint inv_cycle[int];

  always @(posedge clk)
    if (rst_n) begin
      if (xlate.rsp_valid[0] && live.exists(int'(xlate.rsp_desc[0]))) begin
        automatic int d = int'(xlate.rsp_desc[0]);
        if (xlate.rsp_status[0] == XLATE_HIT) lane0_hit[d] = 1;
        case (xlate.rsp_status[0])
          XLATE_HIT, XLATE_FAULT:
          check(d, xlate.rsp_status[0], xlate.rsp_pfn[0], xlate.rsp_fault[0]);
          XLATE_RETRY: retry[d] = 1;
          default: ;
        endcase
      end
      if (xlate.rsp_valid[1]) begin
        automatic int d = int'(xlate.rsp_desc[1]);
        if (!live.exists(d)) fail($sformatf("lane 1 for unknown desc %0d", d));
        else check(d, xlate.rsp_status[1], xlate.rsp_pfn[1], xlate.rsp_fault[1]);
      end
    end

  task automatic translate(int d, int f, int pasid, longint vpn, bit write);
    int waited = 0;
    do begin
      retry.delete(d);
      lookup(d, f, pasid, vpn, write);
      repeat (3) @(negedge clk);
      while (live.exists(
          d
      ) && !retry.exists(
          d
      ) && waited < 20000) begin
        @(negedge clk);
        waited++;
      end
    end while (retry.exists(
        d
    ) && waited < 20000);
    if (live.exists(d)) fail($sformatf("no answer for desc %0d vpn %h", d, vpn));
  endtask

  task automatic drain();
    int waited = 0;
    while (live.size() > 0 && waited < 50000) begin
      @(negedge clk);
      waited++;
      foreach (retry[d]) begin
        req_t request = live[d];
        retry.delete(d);
        lookup(d, request.f, request.pasid, request.vpn, request.write);
        break;
      end
    end
    if (live.size() > 0) fail($sformatf("%0d lookups unanswered", live.size()));
  endtask

  // ==========================================================================
  // Neighbour installs
  // ==========================================================================

  typedef struct {
    int f;
    int pasid;
    longint vpn;
    logic [PFN_W-1:0] pfn;
    longint at;
  } install_t;

  install_t neighbour_installs[$];
  bit neighbour_fence = 0;
  int neighbour_fence_func = 0;

  always @(posedge clk)
    if (rst_n && u_tlb.install_valid && u_tlb.result_neighbour_q) begin
      neighbour_installs.push_back('{int'(u_tlb.result_func_q), int'(u_tlb.result_pasid_q),
                                   longint'(u_tlb.result_vpn_q), u_tlb.result_pfn_q, cycle});
      if (neighbour_fence && int'(u_tlb.result_func_q) == neighbour_fence_func)
        fail(
            $sformatf(
            "neighbour install of vpn %h after the invalidation of its function", u_tlb.result_vpn_q
            ));
    end

  // a neighbour is installed when its PTE passes every check of a 4 KB or 64 KB leaf
  function automatic bit ref_installable(int f, int pasid, longint vpn);
    automatic ref_t r = ref_walk(f, pasid, vpn, 0);
    return r.fault == FLT_NONE || r.fault == FLT_PERM_R;
  endfunction

  // count of a key, zero where it was never counted
  function automatic int count_of(ref int counts[int], input int key);
    return counts.exists(key) ? counts[key] : 0;
  endfunction

  int prefetch_hits[int];
  always @(posedge clk)
    if (rst_n && u_walker.u_slots.look_used) begin
      automatic int f = int'(u_walker.u_slots.upper_lookup_func);
      prefetch_hits[f] = prefetch_hits.exists(f) ? prefetch_hits[f] + 1 : 1;
    end

  task automatic invalidate(ebl_inv_kind_e kind, int f, int pasid, longint vpn, int order);
    @(negedge clk);
    inv.valid = 1;
    inv.kind  = kind;
    inv.func  = FUNC_W'(f);
    inv.pasid = PASID_W'(pasid);
    inv.vpn   = VPN_W'(vpn);
    inv.order = 6'(order);
    @(negedge clk);
    inv.valid = 0;
    inv.epoch[f] = !inv.epoch[f];
  endtask

  `include "ebl_xlate_cases.svh"

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    #4000000;
    $display("EBL_TEST_FAIL watchdog");
    $error("watchdog");
    $finish;
  end

endmodule
