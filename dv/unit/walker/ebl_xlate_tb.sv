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

  logic   clk = 0;
  logic   rst_n = 0;
  longint cycle = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  ebl_func_if #(.NF(NF)) func_state ();
  ebl_xlate_if #(.NF(NF)) xlate ();
  ebl_walk_if #(.NF(NF)) walk ();
  ebl_ctx_if ctx ();
  ebl_inv_if #(.NF(NF)) inv ();
  ebl_itag_if #(.NF(NF)) itag ();
  ebl_icpl_if icpl ();
  ebl_tx_src_if #(.NF(NF)) tx ();
  ebl_reg_if regs ();
  logic [NF-1:0] ack_tlb, ack_ctx, ack_walk;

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
  task automatic fail(string m);
    errors++;
    $display("EBL_TEST_FAIL [%0d] %s", cycle, m);
    $error("%s", m);
    if (errors > 10) $finish;
  endtask

  // ------------------------------------------------------------ host memory
  logic [63:0] mem[longint];
  longint next_page = 64'h1000_0000;
  longint reads = 0;
  bit bad_line[longint];

  function automatic longint alloc_page();
    automatic longint p = next_page;
    next_page += 4096;
    return p;
  endfunction

  function automatic logic [63:0] rd(longint a);
    return mem.exists(a) ? mem[a] : 64'h0;
  endfunction

  longint pasid_table[NF];
  longint root[longint];

  function automatic longint root_of(int f, int pasid);
    automatic longint key = (longint'(f) << 32) | pasid;
    if (!root.exists(key)) begin
      root[key] = alloc_page();
      mem[pasid_table[f]+8*pasid] = root[key] | 64'h1;
    end
    return root[key];
  endfunction

  // map one page; size 0 4K, 1 64K, 2 2M
  function automatic void map(int f, int pasid, longint vpn, longint pfn, int size, bit r, bit w,
                              logic [63:0] extra = 0);
    automatic longint t = root_of(f, pasid);
    for (int level = 4; level >= 2; level--) begin
      automatic longint idx = (vpn >> (9 * (level - 1))) & 511;
      automatic longint a = t + 8 * idx;
      if (level == 2 && size == 2) begin
        mem[a] = (pfn << 12) | 64'h3 | (r << 2) | (w << 3) | extra;
        return;
      end
      if (!rd(a) [0]) mem[a] = alloc_page() | 64'h1;
      t = rd(a) & 64'h000F_FFFF_FFFF_F000;
    end
    if (size == 1) begin
      for (int i = 0; i < 16; i++) begin
        mem[t+8*(((vpn&~15)+i)&511)] = (pfn << 12) | 64'h23 | (r << 2) | (w << 3) | extra;
      end
    end else begin
      mem[t+8*(vpn&511)] = (pfn << 12) | 64'h3 | (r << 2) | (w << 3) | extra;
    end
  endfunction

  // software walk as the table format states it
  typedef struct {
    ebl_fault_e fault;
    logic [39:0] pfn;
    bit r, w;
  } ref_t;
  function automatic ref_t ref_walk(int f, int pasid, longint vpn, bit write);
    ref_t res;
    logic [63:0] e;
    longint t;
    res.fault = FLT_NONE;
    res.pfn = 0;
    res.r = 0;
    res.w = 0;
    if ((pasid >> 8) != 0) begin
      res.fault = FLT_PASID_RANGE;
      return res;
    end
    if (bad_line.exists((pasid_table[f] + 8 * pasid) & ~63)) begin
      res.fault = FLT_READ_ERR;
      return res;
    end
    e = rd(pasid_table[f] + 8 * pasid);
    if (!e[0]) begin
      res.fault = FLT_PASID_INV;
      return res;
    end
    t = e & 64'h000F_FFFF_FFFF_F000;
    for (int level = 4; level >= 1; level--) begin
      if (bad_line.exists((t + 8 * ((vpn >> (9 * (level - 1))) & 511)) & ~63)) begin
        res.fault = FLT_READ_ERR;
        return res;
      end
      e = rd(t + 8 * ((vpn >> (9 * (level - 1))) & 511));
      if (!e[0]) begin
        res.fault = FLT_PTE_INV;
        return res;
      end
      if ((e & PTE_RSVD_MASK) != 0) begin
        res.fault = FLT_PTE_RSVD;
        return res;
      end
      if (level >= 3 && e[1]) begin
        res.fault = FLT_LEVEL;
        return res;
      end
      if (level == 1 && !e[1]) begin
        res.fault = FLT_LEVEL;
        return res;
      end
      if (e[1]) begin
        longint off;
        if (level == 2) begin
          if (e[5] || (e & PTE_2M_RSVD) != 0) begin
            res.fault = FLT_PTE_RSVD;
            return res;
          end
          off = vpn & 511;
        end else if (e[5]) begin
          if ((e & PTE_64K_RSVD) != 0) begin
            res.fault = FLT_PTE_RSVD;
            return res;
          end
          off = vpn & 15;
        end else off = 0;
        res.pfn = e[51:12] | off;
        res.r   = e[2];
        res.w   = e[3];
        if (write && !res.w) res.fault = FLT_PERM_W;
        if (!write && !res.r) res.fault = FLT_PERM_R;
        return res;
      end
      if ((e & PTE_TABLE_RSVD) != 0) begin
        res.fault = FLT_PTE_RSVD;
        return res;
      end
      t = e & 64'h000F_FFFF_FFFF_F000;
    end
    return res;
  endfunction

  // ------------------------------------------------------------ tag manager
  int tags_held[NF];
  int next_tag = 512;
  bit tag_busy[int];
  int gnt_delay = 0;
  // tags are answered here by their completions only, never by a deadline
  assign itag.due = '0;
  always @(negedge clk) begin
    itag.gnt = 0;
    for (int f = 0; f < NF; f++) begin
      itag.func_full[f]    = tags_held[f] >= INT_TAG_CAP;
      itag.func_pf_full[f] = tags_held[f] >= INT_TAG_CAP - 1;
    end
    #0;
    if (rst_n && itag.req_valid) begin
      if (gnt_delay == 0) gnt_delay = $urandom_range(3, 1);
      else begin
        gnt_delay--;
        if (gnt_delay == 0) begin
          int t;
          do begin
            t = 512 + $urandom_range(63, 0);
          end while (tag_busy.exists(
              t
          ));
          tag_busy[t] = 1;
          itag.gnt = 1;
          itag.gnt_tag = TAG_W'(t);
          tags_held[itag.req_func]++;
        end
      end
    end
  end

  // ------------------------------------------------------------ transmit and completions
  typedef struct {
    longint due;
    int tag;
    longint addr;
    int func;
    logic [511:0] line;
  } cpl_t;
  cpl_t pending[$];
  int tag_func[int];
  int open_grants = 0;
  bit granted_last = 0;
  longint reads_func[int];
  bit hold_cpl[int];
  always @(negedge clk) begin
    tx.gnt = 0;
    tx.req_ready = 1;
    if (rst_n && !granted_last && open_grants < GNT_DEPTH && tx.rdy != 0) begin
      for (int f = 0; f < NF; f++)
      if (tx.rdy[f] && func_state.bme[f] && !tx.gnt) begin
        tx.gnt = 1;
        tx.gnt_func = FUNC_W'(f);
      end
    end
    granted_last = tx.gnt;
  end
  always @(posedge clk) begin
    if (tx.gnt) open_grants++;
    if (tx.req_valid && tx.req_ready) begin
      cpl_t c;
      open_grants--;
      c.due  = cycle + RTT + $urandom_range(RTT_JITTER, 0);
      c.tag  = int'(tx.req_tag);
      c.addr = tx.req_addr;
      c.func = int'(tx.req_func);
      for (int w = 0; w < 8; w++) c.line[64*w+:64] = rd(c.addr + 8 * w);
      if (tx.req_len != 16 || tx.req_addr[5:0] != 0) fail("bad walk read shape");
      if (!tag_busy.exists(c.tag)) fail("read on a tag not granted");
      pending.push_back(c);
      reads++;
      reads_func[c.func] = reads_func.exists(c.func) ? reads_func[c.func] + 1 : 1;
    end
    if (itag.drop_valid) begin
      automatic int t = int'(itag.drop_tag);
      if (!tag_busy.exists(t)) fail("drop of a tag not held");
      foreach (pending[i])
      if (pending[i].tag == t) begin
        pending.delete(i);
        break;
      end
      tag_busy.delete(t);
      tags_held[tag_func_of(t)]--;
    end
  end
  int tag_owner[int];
  always @(posedge clk) if (itag.gnt) tag_owner[int'(itag.gnt_tag)] = int'(itag.req_func);
  function automatic int tag_func_of(int t);
    return tag_owner[t];
  endfunction

  always @(negedge clk) begin
    icpl.valid = 0;
    foreach (pending[i]) begin
      if (pending[i].due <= cycle && !hold_cpl.exists(pending[i].func)) begin
        icpl.valid = 1;
        icpl.tag = TAG_W'(pending[i].tag);
        icpl.data = pending[i].line;
        icpl.status = bad_line.exists(pending[i].addr) ? ICPL_UR : ICPL_OK;
        tag_busy.delete(pending[i].tag);
        tags_held[tag_owner[pending[i].tag]]--;
        pending.delete(i);
        break;
      end
    end
  end

  // ------------------------------------------------------------ register writes
  task automatic reg_write(int f, logic [12:0] a, logic [31:0] d);
    @(negedge clk);
    regs.req_valid = 1;
    regs.req_write = 1;
    regs.req_func = FUNC_W'(f);
    regs.req_addr = a;
    regs.req_wdata = d;
    regs.req_be = 4'hF;
    @(negedge clk);
    regs.req_valid = 0;
    @(negedge clk);
  endtask

  // ------------------------------------------------------------ requester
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

  bit nocheck[int];
  ebl_fault_e expect_fault[int];
  task automatic check(int d, ebl_xlate_status_e st, logic [39:0] pfn, ebl_fault_e fault);
    automatic ref_t r = ref_walk(live[d].f, live[d].pasid, live[d].vpn, live[d].write);
    if (nocheck.exists(d)) begin
      nocheck.delete(d);
    end else if (expect_fault.exists(d)) begin
      if (st != XLATE_FAULT || fault != expect_fault[d])
        fail($sformatf("desc %0d vpn %h: expected fault %s got %s %s", d, live[d].vpn,
                       expect_fault[d].name(), st.name(), fault.name()));
      expect_fault.delete(d);
    end else if (r.fault != FLT_NONE) begin
      if (st != XLATE_FAULT || fault != r.fault)
        fail($sformatf(
             "desc %0d vpn %h: expected fault %s got %s %s",
             d,
             live[d].vpn,
             r.fault.name(),
             st.name(),
             fault.name()
             ));
    end else if (st != XLATE_HIT || pfn != r.pfn) begin
      fail($sformatf(
           "desc %0d vpn %h: expected pfn %h got %s %h %s",
           d,
           live[d].vpn,
           r.pfn,
           st.name(),
           pfn,
           fault.name()
           ));
    end
    live.delete(d);
    answered++;
    last_answer = cycle;
  endtask

  bit retry[int];
  bit hit0[int];
  longint inv_cycle[int];
  always @(posedge clk)
    if (rst_n) begin
      if (xlate.rsp_valid[0] && live.exists(int'(xlate.rsp_desc[0]))) begin
        automatic int d = int'(xlate.rsp_desc[0]);
        if (xlate.rsp_status[0] == XLATE_HIT) hit0[d] = 1;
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
        req_t r = live[d];
        retry.delete(d);
        lookup(d, r.f, r.pasid, r.vpn, r.write);
        break;
      end
    end
    if (live.size() > 0) fail($sformatf("%0d lookups unanswered", live.size()));
  endtask

  // ------------------------------------------------------------ neighbour installs
  typedef struct {
    int f;
    int pasid;
    longint vpn;
    logic [39:0] pfn;
    longint at;
  } install_t;
  install_t nb_installs[$];
  bit nb_fence = 0;
  int nb_fence_func = 0;
  always @(posedge clk)
    if (rst_n && u_tlb.install_valid && u_tlb.result_neighbour_q) begin
      nb_installs.push_back('{int'(u_tlb.result_func_q), int'(u_tlb.result_pasid_q),
                             longint'(u_tlb.result_vpn_q), u_tlb.result_pfn_q, cycle});
      if (nb_fence && int'(u_tlb.result_func_q) == nb_fence_func)
        fail($sformatf("neighbour install of vpn %h after the invalidation of its function",
                       u_tlb.result_vpn_q));
    end

  // a neighbour is installed when its PTE passes every check of a 4 KB or 64 KB leaf
  function automatic bit ref_installable(int f, int pasid, longint vpn);
    automatic ref_t r = ref_walk(f, pasid, vpn, 0);
    return r.fault == FLT_NONE || r.fault == FLT_PERM_R;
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

  initial begin
    xlate.req_valid = 0;
    xlate.cancel_valid = 0;
    inv.valid = 0;
    inv.epoch = '0;
    regs.req_valid = 0;
    func_state.link_up = 1;
    func_state.bme = '1;
    func_state.mps = '0;
    func_state.mrrs = '0;
    func_state.msix_en = '0;
    func_state.msix_mask = '0;
    func_state.rid = '0;
    func_state.quiesce = '0;
    itag.gnt = 0;
    icpl.valid = 0;
    tx.gnt = 0;
    tx.done = '0;
    for (int f = 0; f < NF; f++) begin
      tags_held[f]   = 0;
      pasid_table[f] = alloc_page();
    end
    repeat (4) @(negedge clk);
    rst_n = 1;
    for (int f = 0; f < 3; f++) begin
      reg_write(f, REG_PASID_BASE_LO, 32'(pasid_table[f]));
      reg_write(f, REG_PASID_BASE_HI, 32'(pasid_table[f] >> 32));
      reg_write(f, REG_PASID_SIZE, 8);
    end

    // Cold misses 2 MB apart, each one leaf line of its own, all at once.
    // A walk slot is one of the WALK_CAP walks the function may hold.
    if (SCATTER > 0) begin
      longint start, stop;
      int slot_cycles;
      for (int i = 0; i < SCATTER; i++) map(1, 9, 64'h80000 + 512 * i, 64'h90000 + i, 0, 1, 1);
      start = cycle;
      for (int i = 0; i < SCATTER; i++) lookup(i, 1, 9, 64'h80000 + 512 * i, 0);
      drain();
      stop = cycle;
      slot_cycles = int'((stop - start) * WALK_CAP / SCATTER);
      $display("SCATTER misses=%0d latency=%0d..%0d cycles=%0d per_walk=%0d per_walk_slot=%0d reads=%0d",
               SCATTER, RTT, RTT + RTT_JITTER, stop - start, (stop - start) / SCATTER, slot_cycles,
               reads);
      $display("EBL_MEASURE scatter_walk_slot %0d cycles %0d", slot_cycles, 5 * (RTT + RTT_JITTER));
      if (slot_cycles > 5 * (RTT + RTT_JITTER))
        fail($sformatf("%0d cycles per walk slot, above five dependent reads", slot_cycles));
      if (errors == 0) $display("EBL_TEST_PASS");
      $finish;
    end

    if (SEQ_PAGES > 0) begin
      longint start, stop;
      for (int i = 0; i < SEQ_PAGES + 8; i++) map(1, 5, 64'h40000 + i, 64'h80000 + i, 0, 1, 1);
      start = cycle;
      for (int i = 0; i < SEQ_PAGES; i++) begin
        longint due;
        due = start + 35 * i;
        while (cycle < due) @(negedge clk);
        translate(i % 200, 1, 5, 64'h40000 + i, 0);
      end
      stop = cycle;
      $display("SEQ pages=%0d cycles=%0d ideal=%0d ratio=%0.3f reads=%0d", SEQ_PAGES, stop - start,
               35 * SEQ_PAGES, real'(35 * SEQ_PAGES) / real'(stop - start), reads);
      if (errors == 0) $display("EBL_TEST_PASS");
      $finish;
    end

    // identity and non-identity pages of every size, faults
    for (int i = 0; i < 64; i++) map(0, 1, 64'h100 + i, 64'h100 + i, 0, 1, 1);
    map(0, 1, 64'h2000, 64'h7000, 1, 1, 1);
    map(0, 1, 64'h40000, 64'h3_0000, 2, 1, 0);
    map(1, 2, 64'h300, 64'h1234, 0, 0, 1);
    map(1, 2, 64'h301, 64'h1235, 0, 1, 1, 64'h40);  // reserved bit
    map(1, 2, 64'h2010, 64'h5011, 1, 1, 1);  // 64K with low address bits set
    for (int i = 0; i < 64; i++) translate(i, 0, 1, 64'h100 + i, i % 2);
    for (int i = 0; i < 16; i++) translate(70, 0, 1, 64'h2000 + i, 0);
    translate(71, 0, 1, 64'h40000 + 77, 0);
    translate(72, 0, 1, 64'h40000 + 78, 1);
    translate(73, 1, 2, 64'h300, 0);
    translate(74, 1, 2, 64'h300, 1);
    translate(75, 1, 2, 64'h301, 0);
    translate(76, 1, 2, 64'h302, 0);
    translate(77, 1, 2, 64'h2010, 0);
    translate(78, 1, 3, 64'h300, 0);  // PASID entry invalid
    translate(79, 1, 300, 64'h300, 0);  // PASID out of range
    translate(80, 2, 1, 64'h300, 0);  // empty table
    $display("[%0d] basic done, reads %0d", cycle, reads);

    // a prefetched line with a bad PTE faults only its own page
    for (int i = 0; i < 64; i++)
    map(0, 4, 64'h8000 + i, 64'h9000 + i, 0, 1, 1, (i == 21) ? 64'h80 : 0);
    for (int i = 0; i < 64; i++) translate(100 + (i % 50), 0, 4, 64'h8000 + i, 0);
    $display("[%0d] prefetch pass done, reads %0d", cycle, reads);

    // neighbour fill: the other valid PTEs of the line, of its own PASID only
    for (int i = 0; i < 8; i++) begin
      map(0, 6, 64'h9000 + i, 64'hC000 + i, 0, 1, i != 6, (i == 3) ? 64'h80 : 0);
      map(0, 7, 64'h9000 + i, 64'hD000 + i, 0, 1, 1);
    end
    nb_installs.delete();
    translate(60, 0, 6, 64'h9000, 0);
    repeat (30) @(negedge clk);
    begin
      bit seen[longint];
      foreach (nb_installs[i]) begin
        automatic install_t n = nb_installs[i];
        automatic ref_t r = ref_walk(n.f, n.pasid, n.vpn, 0);
        if (n.f != 0 || n.pasid != 6 || n.vpn[63:3] != 64'h9000 >> 3 || n.vpn == 64'h9000)
          fail($sformatf("neighbour install of f %0d PASID %0d vpn %h", n.f, n.pasid, n.vpn));
        else if (!ref_installable(0, 6, n.vpn) || n.pfn != r.pfn)
          fail($sformatf("neighbour vpn %h installed with pfn %h, expected %s %h", n.vpn, n.pfn,
                         r.fault.name(), r.pfn));
        seen[n.vpn] = 1;
      end
      for (int i = 1; i < 8; i++)
        if (ref_installable(0, 6, 64'h9000 + i) != seen.exists(64'h9000 + i))
          fail($sformatf("neighbour vpn %h installed %0d times", 64'h9000 + i,
                         seen.exists(64'h9000 + i)));
      if (seen.size() != 6) fail($sformatf("%0d neighbours installed, expected 6", seen.size()));
    end
    begin
      automatic longint reads_then = reads;
      for (int i = 1; i < 8; i++) begin
        hit0.delete(61);
        translate(61, 0, 6, 64'h9000 + i, 0);
        if (ref_installable(0, 6, 64'h9000 + i) && !hit0.exists(61))
          fail($sformatf("vpn %h missed the TLB after its line was used", 64'h9000 + i));
      end
      if (reads != reads_then) fail("a neighbour of a used line was read again");
      hit0.delete(62);
      translate(62, 0, 7, 64'h9001, 0);
      if (hit0.exists(62)) fail("a page of another PASID hit a neighbour install");
    end
    $display("[%0d] neighbour fill done, reads %0d", cycle, reads);

    // Two invalidations of the function while the install of page 5 of a used
    // line is queued: nothing of the function is installed after the first.
    for (int i = 0; i < 8; i++) map(0, 6, 64'hA000 + i, 64'hE000 + i, 0, 1, 1);
    nb_installs.delete();
    fork
      translate(63, 0, 6, 64'hA000, 0);
      begin
        while (!(walk.rsp_valid && walk.rsp_neighbour && walk.rsp_vpn == VPN_W'(64'hA001)))
          @(posedge clk);
        map(0, 6, 64'hA005, 64'hF005, 0, 1, 1);
        @(negedge clk);
        // the first invalidation is raised here so that the fence starts with it
        if (!u_walker.neighbour_held[0]) fail("no neighbour install queued at the invalidation");
        nb_fence = 1;
        nb_fence_func = 0;
        inv.valid = 1;
        inv.kind  = INV_RANGE;
        inv.func  = 0;
        inv.pasid = 6;
        inv.vpn   = VPN_W'(64'hA005);
        inv.order = 0;
        @(negedge clk);
        inv.valid = 0;
        inv.epoch[0] = !inv.epoch[0];
        invalidate(INV_RANGE, 0, 6, 64'hA005, 0);
      end
    join
    repeat (20) @(negedge clk);
    nb_fence = 0;
    foreach (nb_installs[i])
      if (nb_installs[i].vpn == 64'hA005) fail("the invalidated page was installed");
    translate(64, 0, 6, 64'hA005, 0);
    translate(65, 0, 6, 64'hA006, 0);
    $display("[%0d] neighbour invalidation done, %0d installed", cycle, nb_installs.size());

    // Short sequential buffers leave prefetched lines that are never used.
    // Another function's stream must still be prefetched.
    for (int b = 0; b < 12; b++)
      for (int i = 0; i < 16; i++)
        map(0, 8, 64'h10_0000 + 64'h1000 * b + i, 64'h1_0000 + 64 * b + i, 0, 1, 1);
    for (int i = 0; i < 128; i++) map(1, 4, 64'h20_0000 + i, 64'h2_0000 + i, 0, 1, 1);
    for (int b = 0; b < 12; b++)
      for (int i = 0; i < 16; i++) translate(66, 0, 8, 64'h10_0000 + 64'h1000 * b + i, 0);
    repeat (4 * RTT) @(negedge clk);
    prefetch_hits.delete();
    for (int i = 0; i < 128; i++) translate(67, 1, 4, 64'h20_0000 + i, 0);
    $display("[%0d] dead lines done, %0d of 16 lines of the stream were prefetched", cycle,
             prefetch_hits.exists(1) ? prefetch_hits[1] : 0);
    if (!prefetch_hits.exists(1) || prefetch_hits[1] < 12)
      fail("the stream after the dead lines was not prefetched");

    // many lookups at once across functions
    for (int i = 0; i < 120; i++) begin
      automatic int f = i % 2;
      lookup(i, f, f ? 2 : 1, f ? 64'h300 + (i % 3) : 64'h100 + (i % 64), 0);
    end
    drain();
    $display("[%0d] burst done", cycle);

    // change a mapping, invalidate, and see the new one
    map(0, 1, 64'h105, 64'hABCD, 0, 1, 1);
    invalidate(INV_RANGE, 0, 1, 64'h105, 0);
    translate(5, 0, 1, 64'h105, 0);
    map(0, 1, 64'h106, 64'hABCE, 0, 1, 1);
    invalidate(INV_PASID, 0, 1, 0, 0);
    translate(6, 0, 1, 64'h106, 0);
    translate(7, 0, 1, 64'h107, 0);
    // a function invalidation must drop the function's leaf lines too
    translate(8, 0, 1, 64'h108, 0);
    map(0, 1, 64'h108, 64'hABCF, 0, 1, 1);
    invalidate(INV_FUNC, 0, 0, 0, 0);
    translate(8, 0, 1, 64'h108, 0);
    // invalidation while walks are in flight
    for (int k = 0; k < 40; k++) begin
      map(0, 1, 64'h200 + k, 64'hA000 + k, 0, 1, 1);
      nocheck[10] = 1;
      lookup(10, 0, 1, 64'h200 + k, 0);
      repeat ($urandom_range(5 * RTT, 0)) @(negedge clk);
      map(0, 1, 64'h200 + k, 64'hB000 + k, 0, 1, 1);
      invalidate(INV_RANGE, 0, 1, 64'h200 + k, 0);
      drain();
      translate(11, 0, 1, 64'h200 + k, 0);
    end
    $display("[%0d] invalidation done", cycle);

    // a table read error
    bad_line[pasid_table[2]+0] = 1;
    map(2, 3, 64'h500, 64'h600, 0, 1, 1);
    translate(12, 2, 3, 64'h500, 0);

    // Bus master enable clears while the PASID-table read of a walk is out.
    // The walk faults when it needs its level-4 read, and no read of the
    // function follows when the enable is set again.
    begin
      longint reads_then;
      longint waited;
      map(2, 9, 64'h700, 64'h800, 0, 1, 1);
      hold_cpl[2] = 1;
      reads_then = reads_func.exists(2) ? reads_func[2] : 0;
      expect_fault[17] = FLT_BME;
      lookup(17, 2, 9, 64'h700, 0);
      waited = 0;
      while ((reads_func.exists(2) ? reads_func[2] : 0) == reads_then && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= 2000) fail("the walk sent no PASID-table read");
      func_state.bme[2] = 0;
      repeat (20) @(negedge clk);
      reads_then = reads_func[2];
      hold_cpl.delete(2);
      waited = 0;
      while (live.exists(17) && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (live.exists(17)) fail("no answer for the walk that met bus master enable clear");
      repeat (100) @(negedge clk);
      func_state.bme[2] = 1;
      repeat (200) @(negedge clk);
      if (reads_func[2] != reads_then)
        fail($sformatf("%0d table reads after bus master enable cleared",
                       reads_func[2] - reads_then));
      translate(18, 2, 9, 64'h700, 0);
    end
    $display("[%0d] bus master enable done", cycle);

    // function reset in flight
    lookup(13, 1, 2, 64'h300, 0);
    lookup(14, 0, 1, 64'h120, 0);
    @(negedge clk);
    func_state.quiesce[1] = 1;
    live.delete(13);
    while (!(ack_tlb[1] && ack_ctx[1] && ack_walk[1])) @(negedge clk);
    @(negedge clk);
    func_state.quiesce[1] = 0;
    drain();
    reg_write(1, REG_PASID_BASE_LO, 32'(pasid_table[1]));
    reg_write(1, REG_PASID_BASE_HI, 32'(pasid_table[1] >> 32));
    reg_write(1, REG_PASID_SIZE, 8);
    translate(15, 1, 2, 64'h300, 1);

    // a function reset must drop the function's leaf lines
    translate(16, 1, 2, 64'h301, 0);
    map(1, 2, 64'h301, 64'hAB01, 0, 1, 1);
    func_state.quiesce[1] = 1;
    while (!(ack_tlb[1] && ack_ctx[1] && ack_walk[1])) @(negedge clk);
    @(negedge clk);
    func_state.quiesce[1] = 0;
    reg_write(1, REG_PASID_BASE_LO, 32'(pasid_table[1]));
    reg_write(1, REG_PASID_BASE_HI, 32'(pasid_table[1] >> 32));
    reg_write(1, REG_PASID_SIZE, 8);
    translate(16, 1, 2, 64'h301, 0);
    $display("[%0d] reset done", cycle);

    // random traffic, remaps with invalidations, resets
    for (int f = 0; f < 3; f++) begin
      for (int p = 1; p <= 2; p++) begin
        for (int i = 0; i < 96; i++) begin
          automatic longint vpn = 64'h6000 + (p << 12) + i;
          if (i < 32) map(f, p, vpn, 64'h20000 + f * 4096 + p * 512 + i, 0, 1, i % 7 != 3);
          else if (i < 64) begin
            if (i % 16 == 0) map(f, p, vpn, 64'h30000 + f * 4096 + p * 512 + i, 1, 1, 1);
          end
        end
        map(f, p, 64'h200000 + (p << 10), 64'h40000 + f * 512, 2, 1, 1);
      end
    end
    for (int step = 0; step < RANDOM_STEPS; step++) begin
      automatic int choice = $urandom_range(99, 0);
      automatic int f = $urandom_range(2, 0);
      automatic int p = $urandom_range(2, 1);
      if (step % 250 == 0) $display("[%0d] step %0d live %0d", cycle, step, live.size());
      if (choice < 80) begin
        automatic int d = $urandom_range(199, 100);
        automatic
        longint
        vpn = ($urandom_range(
            3, 0
        ) == 0) ? 64'h200000 + (p << 10) + $urandom_range(
            511, 0
        ) : 64'h6000 + (p << 12) + $urandom_range(
            99, 0
        );
        if (!live.exists(d) && !func_state.quiesce[f]) begin
          // an answer to a lookup made before the last invalidation of its function may be old
          if (inv_cycle.exists(f) && inv_cycle[f] + 2 >= cycle) nocheck[d] = 1;
          else nocheck.delete(d);
          lookup(d, f, p, vpn, $urandom_range(1, 0));
        end
      end else if (choice < 92) begin
        automatic int i = $urandom_range(31, 0);
        automatic longint vpn = 64'h6000 + (p << 12) + i;
        map(f, p, vpn, 64'h50000 + $urandom_range(65535, 0), 0, 1, $urandom_range(1, 0));
        foreach (live[d]) if (live[d].f == f) nocheck[d] = 1;
        invalidate(INV_RANGE, f, p, vpn, $urandom_range(2, 0));
        inv_cycle[f] = cycle;
      end else if (choice < 94) begin
        // a new level 1 table for the 4 KB region, through its level 2 pointer
        automatic longint base = 64'h6000 + (p << 12);
        automatic longint t = root_of(f, p);
        automatic longint fresh = alloc_page();
        for (int level = 4; level >= 3; level--)
        t = rd(t + 8 * ((base >> (9 * (level - 1))) & 511)) & 64'h000F_FFFF_FFFF_F000;
        for (int i = 0; i < 32; i++)
        mem[fresh+8*i] = ((64'h60000 + $urandom_range(65535, 0)) << 12) | 64'hF;
        mem[t+8*((base>>9)&511)] = fresh | 64'h1;
        foreach (live[d]) if (live[d].f == f) nocheck[d] = 1;
        invalidate(INV_RANGE, f, p, base, 9);
        inv_cycle[f] = cycle;
      end else if (choice < 97) begin
        foreach (live[d]) if (live[d].f == f) nocheck[d] = 1;
        invalidate(choice < 96 ? INV_PASID : INV_FUNC, f, p, 0, 0);
        inv_cycle[f] = cycle;
      end else if (choice == 99) begin
        foreach (live[d])
        if (live[d].f == f) begin
          live.delete(d);
          retry.delete(d);
        end
        func_state.quiesce[f] = 1;
        $display("[%0d] reset of %0d", cycle, f);
        while (!(ack_tlb[f] && ack_ctx[f] && ack_walk[f])) begin
          @(negedge clk);
          foreach (live[d])
          if (live[d].f == f) begin
            live.delete(d);
            retry.delete(d);
          end
          if (cycle % 1000 == 0)
            $display(
                "[%0d] waiting ack %b%b%b slots %p reader %p ask %b",
                cycle,
                ack_tlb[f],
                ack_ctx[f],
                ack_walk[f],
                u_walker.u_slots.state_q,
                u_walker.u_reader.state_q,
                itag.req_valid
            );
        end
        @(negedge clk);
        func_state.quiesce[f] = 0;
        reg_write(f, REG_PASID_BASE_LO, 32'(pasid_table[f]));
        reg_write(f, REG_PASID_BASE_HI, 32'(pasid_table[f] >> 32));
        reg_write(f, REG_PASID_SIZE, 8);
      end
      foreach (retry[d]) begin
        automatic req_t r = live[d];
        retry.delete(d);
        if (live.exists(d) && !func_state.quiesce[r.f]) lookup(d, r.f, r.pasid, r.vpn, r.write);
        break;
      end
    end
    drain();
    $display("[%0d] random done, answered %0d reads %0d", cycle, answered, reads);

    repeat (20) @(negedge clk);
    if (u_tlb.u_tlb_chk.failures != 0) fail("TLB checker");
    if (u_walker.u_walker_chk.failures != 0) fail("walker checker");
    if (u_ctx.u_ctx_cache_chk.failures != 0) fail("context checker");
    if (errors == 0) $display("EBL_TEST_PASS");
    $finish;
  end

  initial begin
    #4000000;
    $display("EBL_TEST_FAIL watchdog");
    $error("watchdog");
    $finish;
  end
endmodule
