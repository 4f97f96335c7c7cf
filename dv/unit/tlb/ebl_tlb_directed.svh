// ============================================================================
// ebl_tlb_directed.svh : directed tests of the TLB testbench
// ============================================================================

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

  // R12 same-cycle miss

  assign r12_same_cycle = rst_n && walk.rsp_valid && walk.rsp_vpn == r12_first
      && xlate.rsp_valid[0] && xlate.rsp_status[0] == XLATE_PARK && xlate.rsp_desc[0] == 8'd31;

  always @(posedge clk) begin
    if (r12_same_cycle) begin
      same_cycle_hits++;
    end
  end

  c_r12_same_cycle :
  cover property (@(posedge clk) r12_same_cycle);

  // PLRU replacement order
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

  // invalidation kinds by page size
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
        // against the entry cached before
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

  // cached size of a page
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

    // request and compare cycles
    issue(70, 6, 1, region(48) + 1, 0);
    drive_cancel(70);
    issue(71, 6, 1, region(48) + 2, 0);
    @(negedge clk);
    drive_cancel(71);
    idle(4);

    // answer cycle, lane 1 idle
    issue(72, 6, 1, region(48) + 3, 0);
    idle(1);
    @(negedge clk);
    drive_cancel(72);
    idle(2);

    // parked miss frees its entry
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

    // cancel around a walk delivery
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

    // rest of the buffer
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
