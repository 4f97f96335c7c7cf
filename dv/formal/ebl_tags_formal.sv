// ============================================================================
// ebl_tags_formal.sv : proof harness of tag reuse
// ============================================================================

module ebl_tags_formal
`include "ebl_tags_harness.svh"

  // ==========================================================================
  // Property
  // ==========================================================================

  // A tag is handed out only when it is neither outstanding, nor inside its
  // quarantine or the reset quarantine, nor named by a retire that has not
  // yet reached the buffer.
  tag_not_reused :
  assert property (@(posedge clk) !(rst_n && started && reuse));

  // An internal tag is retired only after every read granted on it has been
  // accepted by the controller.
  read_left_before_retire :
  assert property (@(posedge clk) !(rst_n && started && retire_valid && int'(retire_tag) >= NUM_TAGS)
      || !in_flight[retire_tag[TIDX_W-1:0]]);

  // A read dropped at a link down takes its tag off the list, and a tag
  // still outstanding then has its retire pending or sent, so it ends in
  // quarantine.
  logic             drop_q;
  logic [TAG_W-1:0] drop_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= |issue_drop;
    end
    drop_tag_q <= issue_drop[0] ? issue_tag[0] : issue_tag[1];
  end

  drop_retires :
  assert property (@(posedge clk) !(rst_n && started && drop_q) ||
      (!dut.listed[drop_tag_q[TIDX_W-1:0]] && (dut.state[drop_tag_q[TIDX_W-1:0]] != TS_SENT ||
       dut.pending[drop_tag_q[TIDX_W-1:0]] || dut.retired[drop_tag_q[TIDX_W-1:0]])));

  // Each function's two internal tag counts match its tags not yet counted
  // free, those taken off the cap by a link down left out of the first. A
  // tag leaving quarantine is counted free a cycle after its state.
  logic h_counts;
  logic h_uncount;

  always_comb begin
    h_counts = 1'b1;
    for (int f = 0; f < NF; f++) begin
      int used;
      int held;
      used = 0;
      held = 0;
      for (int i = 0; i < ITAGS; i++) begin
        if ((!dut.int_free[i] || (dut.qexit_q && dut.qexit_tag_q == TAG_W'(NUM_TAGS + i))) &&
            dut.owner[NUM_TAGS+i] == FUNC_W'(f)) begin
          held++;
          if (!dut.uncounted[i]) begin
            used++;
          end
        end
      end
      if (int'(dut.int_used[f]) != used || int'(dut.u_itags.int_held[f]) != held) begin
        h_counts = 1'b0;
      end
    end
    h_uncount = 1'b1;
    for (int i = 0; i < ITAGS; i++) begin
      if (dut.uncounted[i] && (dut.state[NUM_TAGS+i] == TS_RSV || dut.state[NUM_TAGS+i] == TS_SENT)
          && (!dut.retired[NUM_TAGS+i] || dut.pending[NUM_TAGS+i])) begin
        h_uncount = 1'b0;
      end
    end
    if (dut.retire_uncount && (!retire_valid || int'(retire_tag) < NUM_TAGS ||
        int'(retire_tag) >= TAGS || dut.state[retire_tag[TIDX_W-1:0]] == TS_FREE ||
        dut.uncounted[retire_tag[$clog2(ITAGS)-1:0]] ||
        dut.owner[retire_tag[TIDX_W-1:0]] != dut.retire_owner ||
        (dut.state[retire_tag[TIDX_W-1:0]] != TS_QUAR && !dut.retired[retire_tag[TIDX_W-1:0]]))) begin
      h_uncount = 1'b0;
    end
    if (dut.qexit_q && !dut.qexit_dma && (int'(dut.qexit_tag_q) >= TAGS ||
        dut.state[dut.qexit_tag_q[TIDX_W-1:0]] != TS_FREE ||
        dut.owner[dut.qexit_tag_q[TIDX_W-1:0]] != dut.qexit_owner_q ||
        dut.uncounted[dut.qexit_tag_q[$clog2(ITAGS)-1:0]] != dut.qexit_uncounted_q)) begin
      h_uncount = 1'b0;
    end
  end

  itag_counts :
  assert property (@(posedge clk) !(rst_n && started) || h_counts);
  h_uncounted :
  assert property (@(posedge clk) !(rst_n && started) || h_uncount);

  // ==========================================================================
  // Grant and cancel of internal tags
  // ==========================================================================

  logic              int_retire;
  logic [TIDX_W-1:0] retire_index;

  assign int_retire   = retire_valid && int'(retire_tag) >= NUM_TAGS && int'(retire_tag) < TAGS;
  assign retire_index = retire_tag[TIDX_W-1:0];

  // A retire that reaches a unit names a tag granted to it since its take,
  // and a cancel names a tag never granted.
  retire_after_grant :
  assert property (@(posedge clk) !(rst_n && started && int_retire) ||
      retire_reason == RET_CANCEL || retire_reason == RET_STALE || granted[retire_index]);

  cancel_before_grant :
  assert property (@(posedge clk) !(rst_n && started && int_retire && retire_reason == RET_CANCEL)
      || !granted[retire_index]);

  // A tag taken and never granted keeps its cancel pending, off the issue
  // list, until the cancel leaves, whatever marked the tag first. It leaves
  // only once.
  logic [TAGS-1:0] cancel_held;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      cancel_held[t] = !owed[t] ||
          (dut.pending[t] && dut.reason[t] == RET_CANCEL && !dut.listed[t]) ||
          (retire_valid && retire_tag == TAG_W'(t) && retire_reason == RET_CANCEL);
    end
  end

  cancel_pending :
  assert property (@(posedge clk) !(rst_n && started) || &cancel_held);

  cancel_once :
  assert property (@(posedge clk) !(rst_n && started && int_retire) ||
      granted[retire_index] || !retired_once[retire_index]);

  // A grant names the tag taken for its user two cycles before, which has
  // no retire pending, picked or sent.
  for (genvar u = 0; u < 2; u++) begin : g_grant
    grant_live :
    assert property (@(posedge clk) !(rst_n && started && int_gnt[u]) ||
        (window_valid[GRANT_LATENCY-1] && window_user[GRANT_LATENCY-1] == u[0] &&
         int_gnt_tag == window_tag[GRANT_LATENCY-1] && !dut.pending[int_gnt_tag[TIDX_W-1:0]] &&
         !dut.retired[int_gnt_tag[TIDX_W-1:0]] && !retired_once[int_gnt_tag[TIDX_W-1:0]]));
  end

  // ==========================================================================
  // Cover
  // ==========================================================================

  // The solver picks one of two modes at the start. The first runs on DMA
  // tag 0 alone with a tick every cycle, to reach the end of a quarantine in
  // few solver steps. The second runs the internal tags of function 0 alone,
  // with resets and withdrawn requests. A trace of either mode is also a
  // trace of the proof's inputs.
`ifdef COVER
  logic itag_mode;

  always_ff @(posedge clk) begin
    itag_mode <= itag_mode;
  end

  always_comb begin
    if (started) begin
      assume (rst_n);
    end
    if (rst_n && started && !itag_mode) begin
      assume (int_req_valid == '0 && int_drop_valid == '0 && quiesce == '0);
      assume (!flush_valid && issue_valid == '0 && issue_drop == '0 && !release_valid[1]);
      assume (tick_step && quar_step && rsv_tags == 6'd1 && alloc_stamp == tick_count);
      assume (rsv_func == '0 && alloc_func == '0 && rsv_blocks == '0 && alloc_blocks == '0);
      assume (!alloc_epoch && sent_tag == '0 && release_tag[0] == '0 && release_quar[0]);
    end
    if (rst_n && started && itag_mode) begin
      assume (!rsv_commit && !alloc_valid && !sent_valid && !flush_valid && !push_valid);
      assume (issue_valid == '0 && issue_drop == '0 && tx_grant_valid == '0);
      assume (int_drop_valid == '0 && release_valid == '0 && tick_step && quar_step && link_up);
      assume (int_req_prefetch == '0 && int_req_addr == '0 && int_req_func == '0);
    end
  end
`endif

  // reached: a tag handed out again after a quarantine of its own
  logic requar;

  always_comb begin
    requar = 1'b0;
    for (int t = 0; t < TAGS; t++) begin
      if (taken[t] && quar[t]) begin
        requar = 1'b1;
      end
    end
  end

  requar_reached :
  cover property (@(posedge clk) rst_n && started && requar);

  // reached: a reset sweep marking an internal tag in the cycle after its
  // take, the cancel of such a tag, and its cancel retire
  logic [TAGS-1:0] swept_at_take;
  logic [TAGS-1:0] swept_early;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      swept_at_take[t] = dut.swept[t] && window_valid[0] && window_tag[0] == TAG_W'(t);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swept_early <= '0;
    end else begin
      swept_early <= (swept_early | swept_at_take) & ~taken;
    end
  end

  sweep_after_take_reached :
  cover property (@(posedge clk) rst_n && started && |swept_at_take[TAGS-1:NUM_TAGS]);

  swept_cancel_reached :
  cover property (@(posedge clk) rst_n && started && dut.int_cancel &&
      int'(dut.int_cancel_tag) < TAGS && swept_early[dut.int_cancel_tag[TIDX_W-1:0]]);

  swept_cancel_retire_reached :
  cover property (@(posedge clk) rst_n && started && int_retire && retire_reason == RET_CANCEL &&
      swept_early[retire_index]);

endmodule
