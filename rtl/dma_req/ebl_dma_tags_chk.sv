// ============================================================================
// ebl_dma_tags_chk.sv : assertions of the tag pool
// ============================================================================

module ebl_dma_tags_chk
  import ebl_pkg::*;
  import ebl_dma_pkg::*;
#(
    parameter int NF       = 33,
    parameter int NUM_TAGS = 512,
    parameter int ITAGS    = int_pool(NF),
    parameter int ICNT_W   = $clog2(INT_TAG_CAP + 1),
    parameter int POOL_W   = $clog2(ITAGS + 1),
    parameter int FCNT_W   = $clog2(NF + 1)
) (
    input logic clk,
    input logic rst_n,

    // tag lifecycle
    input logic [TICK_CNT_W-1:0]            quar_count,
    input logic [     REG_W-1:0]            cpl_timeout,
    input logic                             reset_quar,
    input logic                             alloc_valid,
    input logic [     TAG_W-1:0]            alloc_tag,
    input logic [     TAG_W-1:0]            take_tag,
    input logic                             sent_valid,
    input logic [     TAG_W-1:0]            sent_tag,
    input logic [      SEGS-1:0]            issue_valid,
    input logic [      SEGS-1:0]            issue_drop,
    input logic [      SEGS-1:0][TAG_W-1:0] issue_tag,
    input logic [      SEGS-1:0]            release_valid,
    input logic [      SEGS-1:0][TAG_W-1:0] release_tag,
    input logic [      SEGS-1:0]            release_quar,
    input logic                             retire_valid,
    input logic [     TAG_W-1:0]            retire_tag,
    input ebl_retire_e                      retire_reason,

    // take and grant
    input logic                  take,
    input logic                  take_free,
    input logic                  take_in_lane,
    input logic                  take_prefetch,
    input logic [    ICNT_W-1:0] take_held,
    input logic [ITAG_USERS-1:0] req_valid,
    input logic [ITAG_USERS-1:0] gnt,
    input logic [     TAG_W-1:0] gnt_tag,
    input logic                  gnt_live,
    input logic                  gnt_due,

    // cancels of withheld grants
    input logic             cancel_valid,
    input logic [TAG_W-1:0] cancel_tag,
    input logic             cancel_taken,
    input logic             cancel_retired,
    input logic             cancel_settled,

    // drops of granted internal tags
    input logic [ITAG_USERS-1:0] drop_valid,
    input logic [ITAG_USERS-1:0] drop_live,
    input logic [ITAG_USERS-1:0] drop_due,

    // transmit grants of internal reads, tags outstanding and not retired,
    // and tags whose granted read has not left
    input logic [    ITAG_USERS-1:0]             tx_gnt_valid,
    input logic [    ITAG_USERS-1:0][ TAG_W-1:0] tx_gnt_tag,
    input logic [NUM_TAGS+ITAGS-1:0]             tag_live,
    input logic [NUM_TAGS+ITAGS-1:0]             tag_listed,
    input logic [NUM_TAGS+ITAGS-1:0][FUNC_W-1:0] tag_owner,
    input logic [            NF-1:0]             quiesce,

    // counts
    input logic [    NF-1:0][ICNT_W-1:0] int_used,
    input logic [    NF-1:0][POOL_W-1:0] int_held,
    input logic [POOL_W-1:0]             free_count,
    input logic [FCNT_W-1:0]             empty_funcs,

    // tags off their function's cap after a link down
    input logic [ ITAGS-1:0]             int_free,
    input logic [ ITAGS-1:0]             uncounted,
    input logic                          uncount_valid,
    input logic [FUNC_W-1:0]             uncount_func,
    input logic                          qexit_q,
    input logic [ TAG_W-1:0]             qexit_tag_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Take and grant
  // ==========================================================================

  // Take from the free pool
  a_take_free :
  assert property (take |-> take_free && !take_in_lane)
  else $error("internal tag taken while live or quarantined");

  // A drop names a tag outstanding with no retire under way, so the tag
  // ends silently and no answer reaches its user or a later owner.
  for (genvar u = 0; u < ITAG_USERS; u++) begin : g_drop_live
    a_drop_live :
    assert property (drop_valid[u] |-> drop_live[u] && !drop_due[u])
    else $error("internal tag dropped while due, retired or already dropped");
  end

  // caps, counted with quarantined tags
  a_take_cap :
  assert property (take |-> take_held < ICNT_W'(INT_TAG_CAP))
  else $error("internal tag taken at the function cap");
  a_take_pf_cap :
  assert property (take && take_prefetch |-> take_held < ICNT_W'(INT_TAG_PF_CAP))
  else $error("prefetch tag taken at the prefetch cap");

  // Grant to a raised request
  for (genvar u = 0; u < ITAG_USERS; u++) begin : g_user
    a_gnt_raised :
    assert property (gnt[u] |-> req_valid[u])
    else $error("internal grant to a withdrawn request");
    a_gnt_one :
    assert property (gnt[u] |=> !gnt[u])
    else $error("internal grant twice in a row");
  end
  a_gnt_live :
  assert property (|gnt |-> gnt_live)
  else $error("internal tag granted after it left its owner");

  // Users take a tag as not due in the cycle of its grant.
  a_gnt_not_due :
  assert property (|gnt |-> !gnt_due)
  else $error("internal tag granted while due");

  // ==========================================================================
  // Tag reuse (ebl_tags proof)
  // ==========================================================================

  // A tag is outstanding from its allocation to its release, and one
  // released with quarantine stays closed until QUAR_TICKS quarantine ticks
  // after its last issue. The ticks are counted here without wrapping.
  localparam int TAGS           = NUM_TAGS + ITAGS;
  localparam int RETIRE_LATENCY = 3;
  localparam int TIDX_W         = $clog2(TAGS);
  localparam int ITAG_W         = $clog2(ITAGS);

  logic        [          TAGS-1:0]            shadow_out;
  logic        [          TAGS-1:0]            shadow_quar;
  int unsigned                                 issue_tick  [TAGS];
  int unsigned                                 tick_total;
  logic        [    TICK_CNT_W-1:0]            tick_last;
  logic        [RETIRE_LATENCY-1:0]            lane_valid;
  logic        [RETIRE_LATENCY-1:0][TAG_W-1:0] lane_tag;
  logic                                        alloc_clear;
  logic                                        take_clear;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TIDX_W-1:0] ti(input logic [TAG_W-1:0] tag);
    return TIDX_W'(tag);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic on_lane(input logic [TAG_W-1:0] tag);
    logic in_lane;
    in_lane = retire_valid && retire_tag == tag;
    for (int k = 0; k < RETIRE_LATENCY; k++) begin
      if (lane_valid[k] && lane_tag[k] == tag) begin
        in_lane = 1'b1;
      end
    end
    return in_lane;
  endfunction

  function automatic logic tag_clear(input logic [TAG_W-1:0] tag);
    logic [TIDX_W-1:0] index;
    index = ti(tag);
    if (int'(tag) >= TAGS) begin
      return 1'b0;
    end
    return !shadow_out[index] && !on_lane(tag) && !reset_quar &&
        !(shadow_quar[index] && tick_total - issue_tick[index] < QUAR_TICKS);
  endfunction

  assign alloc_clear = tag_clear(alloc_tag) && int'(alloc_tag) < NUM_TAGS;
  assign take_clear  = tag_clear(take_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_out  <= '0;
      shadow_quar <= '0;
      tick_total  <= 0;
      tick_last   <= quar_count;
      lane_valid  <= '0;
    end else begin
      tick_last <= quar_count;
      if (quar_count != tick_last) begin
        tick_total <= tick_total + 1;
      end
      lane_valid <= {lane_valid[RETIRE_LATENCY-2:0], retire_valid};
      lane_tag   <= {lane_tag[RETIRE_LATENCY-2:0], retire_tag};

      // Releases, then issues
      for (int s = 0; s < SEGS; s++) begin
        if (release_valid[s] && int'(release_tag[s]) < TAGS) begin
          shadow_out[ti(release_tag[s])]  <= 1'b0;
          shadow_quar[ti(release_tag[s])] <= release_quar[s];
        end
      end
      if (sent_valid && int'(sent_tag) < TAGS) begin
        issue_tick[ti(sent_tag)] <= tick_total;
      end
      for (int s = 0; s < SEGS; s++) begin
        if (issue_valid[s] && int'(issue_tag[s]) < TAGS) begin
          issue_tick[ti(issue_tag[s])] <= tick_total;
        end
      end
      if (alloc_valid && int'(alloc_tag) < TAGS) begin
        shadow_out[ti(alloc_tag)]  <= 1'b1;
        shadow_quar[ti(alloc_tag)] <= 1'b0;
        issue_tick[ti(alloc_tag)]  <= tick_total;
      end
      if (take && int'(take_tag) < TAGS) begin
        shadow_out[ti(take_tag)]  <= 1'b1;
        shadow_quar[ti(take_tag)] <= 1'b0;
        issue_tick[ti(take_tag)]  <= tick_total;
      end
    end
  end

  // No reuse of busy tags
  a_tag_reuse_dma :
  assert property (alloc_valid |-> alloc_clear)
  else $error("DMA tag %0d reused while outstanding or quarantined", alloc_tag);
  a_tag_reuse_int :
  assert property (take |-> take_clear)
  else $error("internal tag %0d reused while outstanding or quarantined", take_tag);

  // ==========================================================================
  // Withheld grants
  // ==========================================================================

  // A cancel comes in the grant cycle, two cycles after the take, and a
  // pending internal tag settles only after three cycles. The cancel thus
  // always finds its tag taken and sets the reason before any retire of the
  // tag is picked.
  logic cancel_internal;
  logic cancel_lane;

  assign cancel_internal = int'(cancel_tag) >= NUM_TAGS && int'(cancel_tag) < TAGS;
  assign cancel_lane     = on_lane(cancel_tag);

  a_cancel_taken :
  assert property (cancel_valid |-> cancel_internal && cancel_taken)
  else $error("internal tag %0d cancelled while not taken", cancel_tag);
  a_cancel_unretired :
  assert property (cancel_valid |-> !cancel_retired && !cancel_lane)
  else $error("internal tag %0d cancelled after its retire was sent", cancel_tag);
  a_cancel_unsettled :
  assert property (cancel_valid |-> !cancel_settled)
  else $error("internal tag %0d cancelled after it settled for retire", cancel_tag);

  // Granted since take, per internal tag
  logic [ITAGS-1:0] granted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted <= '0;
    end else begin
      if (|gnt && int'(gnt_tag) >= NUM_TAGS) begin
        granted[gnt_tag[ITAG_W-1:0]] <= 1'b1;
      end
      if (take) begin
        granted[take_tag[ITAG_W-1:0]] <= 1'b0;
      end
    end
  end

  a_cancel_ungranted :
  assert property (cancel_valid |-> !granted[cancel_tag[ITAG_W-1:0]])
  else $error("internal tag %0d cancelled after its grant", cancel_tag);

  // No unit holds a tag that was never granted, so the buffer must end it
  // silently and without quarantine.
  a_ungranted_cancel :
  assert property (retire_valid && int'(retire_tag) >= NUM_TAGS &&
      !granted[retire_tag[ITAG_W-1:0]] |-> retire_reason == RET_CANCEL)
  else $error("internal tag %0d retired as %s although never granted", retire_tag,
              retire_reason.name());

  // ==========================================================================
  // Internal reads between transmit grant and issue
  // ==========================================================================

  // A read is granted and reported before its tag is retired, the
  // controller accepts it only once reported, and the tag is retired only
  // after the read has left.
  logic [ITAG_USERS-1:0] report_live;
  logic [SEGS-1:0] issue_listed;

  always_comb begin
    for (int u = 0; u < ITAG_USERS; u++) begin
      report_live[u] = int'(tx_gnt_tag[u]) >= NUM_TAGS && tag_live[ti(tx_gnt_tag[u])];
    end
    for (int s = 0; s < SEGS; s++) begin
      issue_listed[s] = int'(issue_tag[s]) < NUM_TAGS || tag_listed[ti(issue_tag[s])];
    end
  end

  for (genvar u = 0; u < ITAG_USERS; u++) begin : g_report
    a_report_live :
    assert property (tx_gnt_valid[u] |-> report_live[u])
    else $error("internal read granted on tag %0d after its retire", tx_gnt_tag[u]);
  end

  for (genvar s = 0; s < SEGS; s++) begin : g_issue
    a_issue_listed :
    assert property (issue_valid[s] |-> issue_listed[s])
    else $error("internal read %0d accepted before its grant was reported", issue_tag[s]);
  end

  // A granted internal read leaves the list when the controller takes it or
  // the arbiter drops it at a link down. Either has ended every read of a
  // function by the end of its reset.
  for (genvar s = 0; s < SEGS; s++) begin : g_drop
    a_drop_listed :
    assert property (issue_drop[s] && int'(issue_tag[s]) >= NUM_TAGS |-> issue_listed[s])
    else $error("internal read %0d dropped before its grant was reported", issue_tag[s]);
  end

  logic [NF-1:0] quiesce_q;
  logic [NF-1:0] func_listed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiesce_q <= '0;
    end else begin
      quiesce_q <= quiesce;
    end
  end

  always_comb begin
    func_listed = '0;
    for (int t = NUM_TAGS; t < TAGS; t++) begin
      for (int f = 0; f < NF; f++) begin
        if (tag_listed[t] && tag_owner[t] == FUNC_W'(f)) begin
          func_listed[f] = 1'b1;
        end
      end
    end
  end

  for (genvar f = 0; f < NF; f++) begin : g_reset_end
    a_reset_unlisted :
    assert property (quiesce_q[f] && !quiesce[f] |-> !func_listed[f])
    else $error("function %0d left its reset with a granted internal read still listed", f);
  end

  a_retire_unlisted :
  assert property (retire_valid && int'(retire_tag) >= NUM_TAGS |-> !tag_listed[ti(retire_tag)])
  else $error("internal tag %0d retired while its read waits to leave", retire_tag);

  // ==========================================================================
  // Counts and reservation
  // ==========================================================================

  for (genvar f = 0; f < NF; f++) begin : g_func
    a_cap :
    assert property (int_used[f] <= ICNT_W'(INT_TAG_CAP))
    else $error("function %0d holds more than the internal cap", f);
  end

  // Per-function counts against the tags. A tag leaving quarantine is
  // counted down a cycle after it is free.
  logic [NF-1:0][POOL_W-1:0] count_used;
  logic [NF-1:0][POOL_W-1:0] count_held;
  logic [  31:0]             held_total;

  always_comb begin
    count_used = '0;
    count_held = '0;
    held_total = '0;
    for (int i = 0; i < ITAGS; i++) begin
      logic [TAG_W-1:0] tag;
      tag = TAG_W'(NUM_TAGS + i);
      if ((!int_free[i] || (qexit_q && qexit_tag_q == tag)) && int'(tag_owner[tag]) < NF) begin
        count_held[tag_owner[tag]] += 1'b1;
        if (!uncounted[i]) begin
          count_used[tag_owner[tag]] += 1'b1;
        end
      end
    end
    for (int f = 0; f < NF; f++) begin
      held_total += 32'(int_held[f]);
    end
  end

  for (genvar f = 0; f < NF; f++) begin : g_count
    a_used_count :
    assert property (32'(int_used[f]) == 32'(count_used[f]))
    else $error("function %0d counts %0d internal tags against its cap, %0d held and counted", f,
                int_used[f], count_used[f]);
    a_held_count :
    assert property (int_held[f] == count_held[f])
    else $error("function %0d holds %0d internal tags, counted %0d", f, count_held[f],
                int_held[f]);
  end

  a_pool_total :
  assert property (32'(free_count) + held_total == ITAGS)
  else $error("free and held internal tags do not add up to the pool");

  // A tag leaves its function's cap only at the function reset retire of a
  // link down, once, while the reset is under way.
  localparam int FIDX_W = (NF > 1) ? $clog2(NF) : 1;

  a_uncount_link :
  assert property (uncount_valid |-> int'(retire_tag) >= NUM_TAGS && retire_reason == RET_FLR &&
      !uncounted[retire_tag[ITAG_W-1:0]] && uncount_func == tag_owner[ti(retire_tag)] &&
      int'(uncount_func) < NF && quiesce[FIDX_W'(uncount_func)])
  else $error("internal tag %0d taken off the cap of function %0d outside a link down",
              retire_tag, uncount_func);

  // Spare tag per idle function
  a_reserve :
  assert property (32'(free_count) >= 32'(empty_funcs))
  else $error("free internal tags below the functions that hold none");
  a_pool :
  assert property (32'(free_count) <= ITAGS)
  else $error("free internal tag count above the pool");

  // ==========================================================================
  // Quarantine against the timeout at issue
  // ==========================================================================

  // A tag released with quarantine is handed out again no sooner than twice
  // the completion timeout in force at its last issue, even when the timeout
  // is lowered meanwhile. The reset quarantine holds for twice the timeout
  // last written during it, or the reset value. The timeout register is read
  // from the requester.
  longint cycle;
  longint issue_cycle[TAGS];
  longint issue_limit[TAGS];
  logic   alloc_long;
  logic   take_long;

  function automatic logic quar_long(input logic [TAG_W-1:0] tag);
    if (int'(tag) >= TAGS || !shadow_quar[ti(tag)]) begin
      return 1'b1;
    end
    return cycle - issue_cycle[ti(tag)] >= issue_limit[ti(tag)];
  endfunction

  assign alloc_long = quar_long(alloc_tag);
  assign take_long  = quar_long(take_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (sent_valid && int'(sent_tag) < TAGS) begin
        issue_cycle[ti(sent_tag)] <= cycle;
        issue_limit[ti(sent_tag)] <= 2 * longint'(cpl_timeout);
      end
      for (int s = 0; s < SEGS; s++) begin
        if (issue_valid[s] && int'(issue_tag[s]) < TAGS) begin
          issue_cycle[ti(issue_tag[s])] <= cycle;
          issue_limit[ti(issue_tag[s])] <= 2 * longint'(cpl_timeout);
        end
      end
      if (alloc_valid && int'(alloc_tag) < TAGS) begin
        issue_cycle[ti(alloc_tag)] <= cycle;
        issue_limit[ti(alloc_tag)] <= 2 * longint'(cpl_timeout);
      end
      if (take && int'(take_tag) < TAGS) begin
        issue_cycle[ti(take_tag)] <= cycle;
        issue_limit[ti(take_tag)] <= 2 * longint'(cpl_timeout);
      end
    end
  end

  a_quar_timeout_dma :
  assert property (alloc_valid |-> alloc_long)
  else $error("DMA tag %0d reused under twice the timeout of its issue", alloc_tag);
  a_quar_timeout_int :
  assert property (take |-> take_long)
  else $error("internal tag %0d reused under twice the timeout of its issue", take_tag);
  logic   [REG_W-1:0] reset_timeout;
  longint             reset_from;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_timeout <= CPL_TIMEOUT_RESET;
      reset_from    <= 0;
    end else if (reset_quar && cpl_timeout != reset_timeout) begin
      reset_timeout <= cpl_timeout;
      reset_from    <= cycle;
    end
  end

  a_reset_quar_timeout :
  assert property (cycle - reset_from < 2 * longint'(reset_timeout) |-> reset_quar)
  else $error("reset quarantine ended under twice the timeout written during it");

endmodule

bind ebl_dma_tags ebl_dma_tags_chk #(
    .NF      (NF),
    .NUM_TAGS(NUM_TAGS),
    .ITAGS   (ITAGS)
) u_tags_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .quar_count    (quar_count),
    .cpl_timeout   (u_regs.timeout),
    .reset_quar    (reset_quar),
    .alloc_valid   (alloc_valid),
    .alloc_tag     (alloc_tag),
    .take_tag      (int_tag),
    .sent_valid    (sent_valid),
    .sent_tag      (sent_tag),
    .issue_valid   (issue_valid),
    .issue_drop    (issue_drop),
    .issue_tag     (issue_tag),
    .release_valid (release_valid),
    .release_tag   (release_tag),
    .release_quar  (release_quar),
    .retire_valid  (retire_valid),
    .retire_tag    (retire_tag),
    .retire_reason (retire_reason),
    .take          (int_take),
    .take_free     (int_free[int_index]),
    .take_in_lane  (retire_lane[ti(int_tag)]),
    .take_prefetch (int_req_prefetch[u_itags.user]),
    .take_held     (int_used[fi(int_take_func)]),
    .req_valid     (int_req_valid),
    .gnt           (int_gnt),
    .gnt_tag       (int_gnt_tag),
    .cancel_valid  (int_cancel),
    .cancel_tag    (int_cancel_tag),
    .cancel_taken  (state[ti(int_cancel_tag)] == TS_SENT),
    .cancel_retired(retired[ti(int_cancel_tag)]),
    .cancel_settled(settled[ti(int_cancel_tag)]),
    .gnt_live      (state[ti(int_gnt_tag)] == TS_SENT && !retired[ti(int_gnt_tag)]),
    .gnt_due       (int_due[int_gnt_tag[ITAG_W-1:0]]),
    .drop_valid    (int_drop_valid),
    .drop_live     ({live[ti(int_drop_tag[1])] && !dropped[ti(int_drop_tag[1])],
                     live[ti(int_drop_tag[0])] && !dropped[ti(int_drop_tag[0])]}),
    .drop_due      ({int_due[int_drop_tag[1][ITAG_W-1:0]], int_due[int_drop_tag[0][ITAG_W-1:0]]}),
    .tx_gnt_valid  (int_tx_gnt_valid),
    .tx_gnt_tag    (int_tx_gnt_tag),
    .tag_live      (live | pending),
    .tag_listed    (listed),
    .tag_owner     (owner),
    .quiesce       (quiesce),
    .int_used      (int_used),
    .int_held      (u_itags.int_held),
    .free_count    (u_itags.free_count),
    .empty_funcs   (u_itags.empty_funcs),
    .int_free      (int_free),
    .uncounted     (uncounted),
    .uncount_valid (int_uncount),
    .uncount_func  (int_uncount_func),
    .qexit_q       (qexit_q),
    .qexit_tag_q   (qexit_tag_q)
);
