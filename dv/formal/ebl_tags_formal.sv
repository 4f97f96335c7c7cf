// ============================================================================
// ebl_tags_formal.sv : proof harness of tag reuse
// ============================================================================

module ebl_tags_formal
`include "ebl_tags_harness.svh"

  // ==========================================================================
  // Shadow of every tag
  // ==========================================================================

  // out: allocated and not yet released by the buffer
  // quar: released with quarantine and not allocated since
  // age: ticks since the last issue, held at QUAR_TICKS
  logic [TAGS-1:0]            out;
  logic [TAGS-1:0]            quar;
  logic [TAGS-1:0]            listed;
  logic [TAGS-1:0][AGE_W-1:0] age;
  logic [TAGS-1:0]            taken;
  logic [TAGS-1:0]            issued;
  logic [TAGS-1:0]            released;
  logic [TAGS-1:0]            released_quar;
  logic [TAGS-1:0]            in_lane;
  logic [TAGS-1:0]            tag_free;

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
      out        <= '0;
      quar       <= '0;
      listed     <= '0;
      age        <= '0;
      lane_valid <= '0;
      lane_tag   <= '0;
      rsv_left   <= '0;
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
      assume (!sent_valid || (int'(sent_tag) < TAGS && listed[sent_tag[TIDX_W-1:0]]));
      assume (!flush_valid || (int'(flush_tag) < TAGS && listed[flush_tag[TIDX_W-1:0]]));
      assume (!(sent_valid && flush_valid && sent_tag == flush_tag));
      for (int s = 0; s < SEGS; s++) begin
        assume (!issue_valid[s] || (int'(issue_tag[s]) < TAGS && (out[issue_tag[s][TIDX_W-1:0]] ||
            (quar[issue_tag[s][TIDX_W-1:0]] && age[issue_tag[s][TIDX_W-1:0]] < AGE_W'(QUAR_TICKS)))));
        assume (!release_valid[s] || (int'(release_tag[s]) < TAGS && out[release_tag[s][TIDX_W-1:0]]));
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

  // ==========================================================================
  // Property
  // ==========================================================================

  // A tag is handed out only when it is neither outstanding, nor inside its
  // quarantine or the reset quarantine, nor named by a retire that has not
  // yet reached the buffer.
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

  tag_not_reused :
  assert property (@(posedge clk) !(rst_n && started && reuse));

  // ==========================================================================
  // Cover
  // ==========================================================================

  // The cover task runs on DMA tag 0 alone with a tick every cycle, to reach
  // the end of a quarantine in few solver steps. Its trace is also a trace of
  // the proof's inputs.
`ifdef COVER
  always_comb begin
    if (started) begin
      assume (rst_n);
    end
    if (rst_n && started) begin
      assume (int_req_valid == '0 && int_drop_valid == '0 && quiesce == '0);
      assume (!flush_valid && issue_valid == '0 && !release_valid[1]);
      assume (tick_step && rsv_tags == 6'd1 && alloc_stamp == tick_count);
      assume (rsv_func == '0 && alloc_func == '0 && rsv_blocks == '0 && alloc_blocks == '0);
      assume (!alloc_epoch && sent_tag == '0 && release_tag[0] == '0 && release_quar[0]);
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

endmodule
