// ============================================================================
// ebl_xfence_rdt_formal.sv : proof harness of the read count release
// ============================================================================

module ebl_xfence_rdt_formal
`include "ebl_tags_harness.svh"

  // ==========================================================================
  // Shadow of every tag
  // ==========================================================================

  // out: allocated and not yet released by the buffer
  // quar: released with quarantine and not allocated since
  // age: ticks since the last issue, held at QUAR_TICKS
  logic [          TAGS-1:0]            out;
  logic [          TAGS-1:0]            quar;
  logic [          TAGS-1:0]            listed;
  logic [          TAGS-1:0]            pushed;
  logic [          TAGS-1:0][AGE_W-1:0] age;
  logic [          TAGS-1:0]            taken;
  logic [          TAGS-1:0]            issued;
  logic [          TAGS-1:0]            released;
  logic [          TAGS-1:0]            released_quar;
  logic [          TAGS-1:0]            in_lane;
  logic [          TAGS-1:0]            sent_seen;
  logic [          TAGS-1:0]            retire_seen;
  logic [          TAGS-1:0]            tag_free;

  logic [RETIRE_LATENCY-1:0]            lane_valid;
  logic [RETIRE_LATENCY-1:0][TAG_W-1:0] lane_tag;
  logic [               5:0]            rsv_left;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      taken[t] = (alloc_valid && alloc_tag == TAG_W'(t)) ||
          (dut.int_take && dut.int_tag == TAG_W'(t));
      issued[t] = taken[t] || (sent_valid && sent_tag == TAG_W'(t));
      released[t] = 1'b0;
      released_quar[t] = 1'b0;
      in_lane[t] = retire_valid && retire_tag == TAG_W'(t);
      for (int s = 0; s < SEGS; s++) begin
        if (issue_valid[s] && issue_tag[s] == TAG_W'(t)) begin
          issued[t] = 1'b1;
        end
        if (release_valid[s] && release_tag[s] == TAG_W'(t)) begin
          released[t]      = 1'b1;
          released_quar[t] = release_quar[s];
        end
      end
      for (int k = 0; k < RETIRE_LATENCY; k++) begin
        if (lane_valid[k] && lane_tag[k] == TAG_W'(t)) begin
          in_lane[t] = 1'b1;
        end
      end
      tag_free[t] = !out[t] && !(quar[t] && age[t] < AGE_W'(QUAR_TICKS)) && !in_lane[t] &&
          !reset_quar;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out         <= '0;
      quar        <= '0;
      listed      <= '0;
      pushed      <= '0;
      sent_seen   <= '0;
      retire_seen <= '0;
      age         <= '0;
      lane_valid  <= '0;
      lane_tag    <= '0;
      rsv_left    <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (issued[t]) begin
          age[t] <= AGE_W'(tick_step);
        end else if (tick_step && age[t] < AGE_W'(QUAR_TICKS)) begin
          age[t] <= age[t] + 1'b1;
        end
        if (taken[t]) begin
          out[t]  <= 1'b1;
          quar[t] <= 1'b0;
        end else if (released[t]) begin
          out[t]  <= 1'b0;
          quar[t] <= released_quar[t];
        end
        if (alloc_valid && alloc_tag == TAG_W'(t)) begin
          pushed[t] <= 1'b0;
        end else if (push_valid && push_tag == TAG_W'(t)) begin
          pushed[t] <= 1'b1;
        end
        if (alloc_valid && alloc_tag == TAG_W'(t)) begin
          sent_seen[t]   <= 1'b0;
          retire_seen[t] <= 1'b0;
        end else begin
          if (sent_valid && sent_tag == TAG_W'(t)) begin
            sent_seen[t] <= 1'b1;
          end
          if (retire_valid && retire_tag == TAG_W'(t)) begin
            retire_seen[t] <= 1'b1;
          end
        end
        if (alloc_valid && alloc_tag == TAG_W'(t)) begin
          listed[t] <= 1'b1;
        end else if ((sent_valid && sent_tag == TAG_W'(t)) ||
                     (flush_valid && flush_tag == TAG_W'(t))) begin
          listed[t] <= 1'b0;
        end
      end
      lane_valid <= {lane_valid[RETIRE_LATENCY-2:0], retire_valid};
      lane_tag   <= {lane_tag[RETIRE_LATENCY-2:0], retire_tag};
      rsv_left   <= rsv_left + (rsv_commit ? rsv_tags : '0) - 6'(alloc_valid);
    end
  end

  // ==========================================================================
  // Contracts of the read path, the controller and the buffer
  // ==========================================================================

  // A burst reserves its tags against the free count before it allocates
  // them, outside the reset quarantine. A request older than the timeout is
  // answered at the queue head and never takes a tag. The issue list hands
  // off or flushes only tags on it. The controller accepts a read only for
  // an outstanding tag or one still in quarantine, and the buffer releases
  // a tag once per allocation, never on both lanes in one cycle.
  always_comb begin
    if (rst_n && started) begin
      assume (int'(rsv_func) < NF);
      assume (int'(alloc_func) < NF);
      for (int u = 0; u < 2; u++) begin
        assume (int'(int_req_func[u]) < NF);
      end
      assume (!rsv_commit || (!reset_quar && rsv_tags <= 6'(BURST_MAX_TAGS) &&
                              dtag_avail >= (TAG_W + 1)'(rsv_tags)));
      assume (!alloc_valid || rsv_left != '0);
      assume (!alloc_valid || TICK_CNT_W'(tick_count - alloc_stamp) < TICK_CNT_W'(TIMEOUT_TICKS));
      assume (!push_valid || (int'(push_tag) < NUM_TAGS && listed[push_tag[TIDX_W-1:0]] &&
                              !pushed[push_tag[TIDX_W-1:0]]));
      assume (!sent_valid || (int'(sent_tag) < TAGS && listed[sent_tag[TIDX_W-1:0]] &&
                              pushed[sent_tag[TIDX_W-1:0]]));
      assume (!flush_valid || (int'(flush_tag) < TAGS && listed[flush_tag[TIDX_W-1:0]] &&
                               pushed[flush_tag[TIDX_W-1:0]]));
      assume (!(sent_valid && flush_valid && sent_tag == flush_tag));
      for (int s = 0; s < SEGS; s++) begin
        assume (!issue_valid[s] || (int'(issue_tag[s]) < TAGS && (out[issue_tag[s][TIDX_W-1:0]] ||
            (quar[issue_tag[s][TIDX_W-1:0]] && age[issue_tag[s][TIDX_W-1:0]] < AGE_W'(QUAR_TICKS)))));
        assume (!release_valid[s] || (int'(release_tag[s]) < TAGS && out[release_tag[s][TIDX_W-1:0]]));
        assume (!release_valid[s] || int'(release_tag[s]) >= NUM_TAGS ||
                sent_seen[release_tag[s][TIDX_W-1:0]] || retire_seen[release_tag[s][TIDX_W-1:0]]);
      end
      assume (!(&issue_valid && issue_tag[0] == issue_tag[1]));
      assume (!(&release_valid && release_tag[0] == release_tag[1]));
    end
  end

  // ==========================================================================
  // Helper invariants
  // ==========================================================================

  logic [TAGS-1:0] h_out;
  logic [TAGS-1:0] h_stamp;
  logic [TAGS-1:0] h_aged;
  logic [TAGS-1:0] h_pending;
  logic [TAGS-1:0] h_listed;
  logic [TAGS-1:0] h_held;
  logic [TAGS-1:0] h_age;
  logic [TAGS-1:0] h_free;
  logic            h_reset;
  logic            h_lane;
  logic            h_count;
  logic [     2:0] dma_free;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      logic busy;
      busy = (dut.state[t] == TS_RSV || dut.state[t] == TS_SENT);
      h_out[t] = (out[t] == busy);
      h_stamp[t] = dut.state[t] == TS_FREE || age[t] >= AGE_W'(QUAR_TICKS) ||
          TICK_CNT_W'(tick_count - dut.issue_stamp[t]) == TICK_CNT_W'(age[t]);
      h_aged[t] = dut.state[t] == TS_FREE || !dut.quar_aged[t] || age[t] >= AGE_W'(QUAR_TICKS);
      h_pending[t] = busy || !dut.pending[t];
      h_listed[t] = (listed[t] == dut.listed[t]) && (!listed[t] || dut.state[t] != TS_FREE);
    end
    h_reset = !reset_quar || (rsv_left == '0 && lane_valid == '0 && !retire_valid);
    for (int t = 0; t < TAGS; t++) begin
      h_held[t] = !dut.held[t] || (dut.state[t] == TS_QUAR && !quar[t]);
      h_age[t] = age[t] <= AGE_W'(QUAR_TICKS);
      h_free[t] = dut.state[t] != TS_FREE ||
          (!in_lane[t] && (!quar[t] || age[t] >= AGE_W'(QUAR_TICKS)));
      if (reset_quar && dut.state[t] != TS_FREE) begin
        h_reset = 1'b0;
      end
    end
    h_lane = (lane_valid == dut.lane_valid);
    for (int k = 0; k < RETIRE_LATENCY; k++) begin
      if (lane_valid[k] && lane_tag[k] != dut.lane_tag[k]) begin
        h_lane = 1'b0;
      end
    end
    dma_free = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      dma_free = dma_free + 3'(dut.state[t] == TS_FREE);
    end
    h_count = (32'(dtag_avail) + 32'(rsv_left) + 32'(dut.qexit_q && dut.qexit_dma) ==
               32'(dma_free));
  end

  h_out_state :
  assert property (@(posedge clk) !(rst_n && started) || &h_out);
  h_issue_stamp :
  assert property (@(posedge clk) !(rst_n && started) || &h_stamp);
  h_quar_aged :
  assert property (@(posedge clk) !(rst_n && started) || &h_aged);
  h_no_pending :
  assert property (@(posedge clk) !(rst_n && started) || &h_pending);
  h_issue_list :
  assert property (@(posedge clk) !(rst_n && started) || &h_listed);
  h_held_state :
  assert property (@(posedge clk) !(rst_n && started) || &h_held);
  h_age_held :
  assert property (@(posedge clk) !(rst_n && started) || &h_age);
  h_free_state :
  assert property (@(posedge clk) !(rst_n && started) || &h_free);
  h_reset_quar :
  assert property (@(posedge clk) !(rst_n && started) || h_reset);
  h_retire_lane :
  assert property (@(posedge clk) !(rst_n && started) || h_lane);
  h_free_count :
  assert property (@(posedge clk) !(rst_n && started) || h_count);


  // no tag handed out while outstanding or quarantined, as in the tag job
  logic reuse;

  always_comb begin
    reuse = 1'b0;
    for (int t = 0; t < TAGS; t++) begin
      if (taken[t] && !tag_free[t]) begin
        reuse = 1'b1;
      end
    end
    if (alloc_valid && int'(alloc_tag) >= NUM_TAGS) begin
      reuse = 1'b1;
    end
  end

  h_tag_not_reused :
  assert property (@(posedge clk) !(rst_n && started && reuse));

  // ==========================================================================
  // Counts of the read tags
  // ==========================================================================

  localparam int DTAG_W = $clog2(NUM_TAGS);

  // function and epoch of every DMA tag as its read was counted
  logic [NUM_TAGS-1:0][FUNC_W-1:0] count_func;
  logic [NUM_TAGS-1:0]             count_epoch;
  logic [    SEGS-1:0]             due;
  logic [    SEGS-1:0][FUNC_W-1:0] due_func;
  logic [    SEGS-1:0]             due_epoch;

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      count_func[alloc_tag[DTAG_W-1:0]]  <= alloc_func;
      count_epoch[alloc_tag[DTAG_W-1:0]] <= alloc_epoch;
    end
  end

  // a read tag given back by the buffer owes one release of its count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due <= '0;
    end else begin
      for (int s = 0; s < SEGS; s++) begin
        due[s] <= release_valid[s] && int'(release_tag[s]) < NUM_TAGS
            && out[release_tag[s][TIDX_W-1:0]];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SEGS; s++) begin
      due_func[s]  <= count_func[release_tag[s][DTAG_W-1:0]];
      due_epoch[s] <= count_epoch[release_tag[s][DTAG_W-1:0]];
    end
  end

  logic h_owner;

  always_comb begin
    h_owner = 1'b1;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (out[t] && (dut.owner[t] != count_func[t] || dut.epoch[t] != count_epoch[t])) begin
        h_owner = 1'b0;
      end
    end
  end

  h_owner_epoch :
  assert property (@(posedge clk) !(rst_n && started) || h_owner);

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The count of a read tag is released exactly once, in the cycle after the
  // buffer gives the tag back, under the function and epoch it was counted
  // with. Drops, flushes and deadlines reach the count only through that.
  for (genvar s = 0; s < SEGS; s++) begin : g_lane
    read_count_held :
    assert property (@(posedge clk) !(rst_n && started) || (fence_dec[s] == due[s]));

    read_count_epoch :
    assert property (@(posedge clk) !(rst_n && started && due[s])
        || (fence_func[s] == due_func[s] && fence_epoch[s] == due_epoch[s]));
  end

  // an accepted read finds the function and epoch of its count
  for (genvar s = 0; s < SEGS; s++) begin : g_issue
    read_issue_counted :
    assert property (@(posedge clk) !(rst_n && started && issue_valid[s]
        && int'(issue_tag[s]) < NUM_TAGS && out[issue_tag[s][TIDX_W-1:0]])
        || (dut.owner[issue_tag[s][TIDX_W-1:0]] == count_func[issue_tag[s][DTAG_W-1:0]]
            && dut.epoch[issue_tag[s][DTAG_W-1:0]] == count_epoch[issue_tag[s][DTAG_W-1:0]]));
  end

  // ==========================================================================
  // Tags retired while listed
  // ==========================================================================

  // The buffer gives a read tag back only after its memory read left or its
  // retire reached it. A listed tag is retired only once it is off the list.
  logic [TAGS-1:0] h_pushed;
  logic [TAGS-1:0] h_told;
  logic [TAGS-1:0] h_unlisted;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      h_pushed[t] = (pushed[t] == dut.pushed[t]);
      h_told[t] = !(dut.told[t] && dut.listed[t]) || (dut.pending[t] && dut.pushed[t]);
      h_unlisted[t] = !listed[t] || (!in_lane[t] && !retire_seen[t] && !sent_seen[t] &&
          !dut.retired[t] && dut.state[t] == TS_RSV && int'(t) < NUM_TAGS);
    end
  end

  h_push_state :
  assert property (@(posedge clk) !(rst_n && started) || &h_pushed);
  h_told_state :
  assert property (@(posedge clk) !(rst_n && started) || &h_told);
  h_listed_live :
  assert property (@(posedge clk) !(rst_n && started) || &h_unlisted);

  // a memory read leaves only for an outstanding tag with no retire
  read_sent_outstanding :
  assert property (@(posedge clk) !(rst_n && started && sent_valid && int'(sent_tag) < NUM_TAGS)
      || (dut.state[sent_tag[TIDX_W-1:0]] == TS_RSV && !dut.retired[sent_tag[TIDX_W-1:0]]
          && !in_lane[sent_tag[TIDX_W-1:0]]));

  // no count is released for a tag still on its issue list
  for (genvar s = 0; s < SEGS; s++) begin : g_unlisted
    read_count_unlisted :
    assert property (@(posedge clk) !(rst_n && started && release_valid[s]
        && int'(release_tag[s]) < NUM_TAGS) || !listed[release_tag[s][TIDX_W-1:0]]);
  end

  // ==========================================================================
  // Cover
  // ==========================================================================

  // The cover task ticks every cycle and leaves out the internal tags, so
  // that the reset quarantine ends in few solver steps.
`ifdef COVER
  always_comb begin
    if (started) begin
      assume (rst_n);
    end
    if (rst_n && started) begin
      assume (tick_step && int_req_valid == '0 && int_drop_valid == '0 && quiesce == '0);
    end
  end
`endif

  // reached: a read tag released under epoch 1 on lane 1
  read_release_reached :
  cover property (@(posedge clk) rst_n && started && fence_dec[1] && fence_epoch[1]);

  // reached: a listed read tag past its deadline, told to its list
  read_stale_reached :
  cover property (@(posedge clk) rst_n && started && stale_valid);

endmodule
