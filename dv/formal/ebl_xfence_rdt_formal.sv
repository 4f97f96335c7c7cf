// ============================================================================
// ebl_xfence_rdt_formal.sv : proof harness of the read count release
// ============================================================================

module ebl_xfence_rdt_formal
`include "ebl_tags_harness.svh"

  // ==========================================================================
  // Push and handshake record of every tag
  // ==========================================================================

  // pushed: on its issue list with its memory read, since its allocation
  // sent_seen, retire_seen: handed off or put on the retire lane since then
  logic [TAGS-1:0] pushed;
  logic [TAGS-1:0] sent_seen;
  logic [TAGS-1:0] retire_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed      <= '0;
      sent_seen   <= '0;
      retire_seen <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (alloc_valid && alloc_tag == TAG_W'(t)) begin
          pushed[t]      <= 1'b0;
          sent_seen[t]   <= 1'b0;
          retire_seen[t] <= 1'b0;
        end else begin
          if (push_valid && push_tag == TAG_W'(t)) begin
            pushed[t] <= 1'b1;
          end
          if (sent_valid && sent_tag == TAG_W'(t)) begin
            sent_seen[t] <= 1'b1;
          end
          if (retire_valid && retire_tag == TAG_W'(t)) begin
            retire_seen[t] <= 1'b1;
          end
        end
      end
    end
  end

  // The issue list pushes a listed tag once and hands off or flushes only a
  // pushed one. The buffer gives a read tag back only after its memory read
  // left or its retire was sent.
  always_comb begin
    if (rst_n && started) begin
      assume (!push_valid || (int'(push_tag) < NUM_TAGS && listed[push_tag[TIDX_W-1:0]] &&
                              !pushed[push_tag[TIDX_W-1:0]]));
      assume (!sent_valid || pushed[sent_tag[TIDX_W-1:0]]);
      assume (!flush_valid || pushed[flush_tag[TIDX_W-1:0]]);
      for (int s = 0; s < SEGS; s++) begin
        assume (!release_valid[s] || int'(release_tag[s]) >= NUM_TAGS ||
                sent_seen[release_tag[s][TIDX_W-1:0]] || retire_seen[release_tag[s][TIDX_W-1:0]]);
      end
    end
  end

  // no tag handed out while outstanding or quarantined, as in the tag job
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
      h_told[t] = (int'(t) < NUM_TAGS || !dut.told[t]) &&
          (!(dut.told[t] && dut.listed[t]) || (dut.pending[t] && dut.pushed[t]));
      h_unlisted[t] = int'(t) >= NUM_TAGS || !listed[t] || (!in_lane[t] && !retire_seen[t] &&
          !sent_seen[t] && !dut.retired[t] && dut.state[t] == TS_RSV);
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
      assume (tick_step && quar_step && int_req_valid == '0 && int_drop_valid == '0 &&
              quiesce == '0);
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
