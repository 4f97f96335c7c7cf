// ============================================================================
// ebl_tlb_scoreboard.svh : reference checks of the TLB testbench
// ============================================================================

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
