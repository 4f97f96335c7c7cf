// ============================================================================
// ebl_dma_tags.sv : tag pool, deadlines and quarantine
// ============================================================================

module ebl_dma_tags
  import ebl_pkg::*;
#(
    parameter int NF       = 33,
    parameter int NUM_TAGS = 512
) (
    input logic clk,
    input logic rst_n,

    input logic [TICK_CNT_W-1:0] tick_count,
    input logic                  reset_quar,
    input logic [        NF-1:0] quiesce,

    // whole-burst reservation
    input  logic              rsv_commit,
    input  logic [FUNC_W-1:0] rsv_func,
    input  logic [       5:0] rsv_tags,
    input  logic [       6:0] rsv_blocks,
    output logic [   TAG_W:0] dtag_avail,

    // DMA tag allocation, one per cycle, always covered by a reservation
    input  logic                  alloc_valid,
    input  logic [    FUNC_W-1:0] alloc_func,
    input  logic [TICK_CNT_W-1:0] alloc_stamp,
    input  logic                  alloc_epoch,
    input  logic [           3:0] alloc_blocks,
    output logic [     TAG_W-1:0] alloc_tag,

    // issue list hand-off and flush
    input logic             sent_valid,
    input logic [TAG_W-1:0] sent_tag,
    input logic             flush_valid,
    input logic [TAG_W-1:0] flush_tag,

    // reads accepted by the controller
    input logic [SEGS-1:0]            issue_valid,
    input logic [SEGS-1:0][TAG_W-1:0] issue_tag,

    // contexts given back by the buffer
    input logic [SEGS-1:0]            release_valid,
    input logic [SEGS-1:0][TAG_W-1:0] release_tag,
    input logic [SEGS-1:0]            release_quar,

    // internal tag users, walker first
    input  logic [      1:0]             int_req_valid,
    input  logic [      1:0][FUNC_W-1:0] int_req_func,
    input  logic [      1:0][       6:0] int_req_addr,
    output logic [      1:0]             int_gnt,
    output logic [TAG_W-1:0]             int_gnt_tag,
    input  logic [      1:0]             int_drop_valid,
    input  logic [      1:0][ TAG_W-1:0] int_drop_tag,
    output logic [   NF-1:0]             int_func_full,

    // internal tag context, ahead of the read engine on the context port
    output logic                        int_ctx_valid,
    output logic           [ TAG_W-1:0] int_ctx_tag,
    output ebl_itag_dest_e              int_ctx_dest,
    output logic           [FUNC_W-1:0] int_ctx_func,
    output logic           [       6:0] int_ctx_addr,

    // retire lane
    output logic                    retire_valid,
    output logic        [TAG_W-1:0] retire_tag,
    output ebl_retire_e             retire_reason,

    // fence counts released with the tag
    output logic [SEGS-1:0]             fence_dec,
    output logic [SEGS-1:0][FUNC_W-1:0] fence_func,
    output logic [SEGS-1:0]             fence_epoch,

    // per-function usage
    output logic [NF-1:0][TAG_W-1:0] tags_used,
    output logic [NF-1:0][     12:0] blocks_used,
    output logic [NF-1:0]            tags_busy,
    output logic [NF-1:0]            tags_freed
);

  // ==========================================================================
  // Tag state
  // ==========================================================================

  localparam int TAGS = NUM_TAGS + INT_TAGS;
  localparam int DTAG_W = $clog2(NUM_TAGS);
  localparam int ITAG_W = $clog2(INT_TAGS);
  localparam int ICNT_W = $clog2(INT_TAG_CAP + 1) + 1;

  typedef enum logic [1:0] {
    TS_FREE,
    TS_RSV,
    TS_SENT,
    TS_QUAR
  } tag_state_e;

  tag_state_e  [    TAGS-1:0]                 state;
  logic        [    TAGS-1:0]                 retired;
  logic        [    TAGS-1:0]                 pending;
  logic        [    TAGS-1:0]                 listed;
  logic        [    TAGS-1:0]                 held;
  ebl_retire_e [    TAGS-1:0]                 reason;
  logic        [    TAGS-1:0][    FUNC_W-1:0] owner;
  logic        [NUM_TAGS-1:0][TICK_CNT_W-1:0] accept_stamp;
  logic        [    TAGS-1:0][TICK_CNT_W-1:0] issue_stamp;
  logic        [NUM_TAGS-1:0]                 epoch;
  logic        [NUM_TAGS-1:0][           3:0] nblocks;

  localparam int TIDX_W = $clog2(TAGS);

  localparam int FIDX_W = (NF > 1) ? $clog2(NF) : 1;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FIDX_W-1:0] fi(input logic [FUNC_W-1:0] f);
    return ({1'b0, f} < (FUNC_W + 1)'(NF)) ? FIDX_W'(f) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // tag and function numbers stay inside their arrays
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TIDX_W-1:0] ti(input logic [TAG_W-1:0] tag);
    return (tag < TAG_W'(TAGS)) ? TIDX_W'(tag) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [TICK_CNT_W-1:0] age(input logic [TICK_CNT_W-1:0] now,
                                                input logic [TICK_CNT_W-1:0] stamp);
    return now - stamp;
  endfunction

  // ==========================================================================
  // Free tag search
  // ==========================================================================

  logic [NUM_TAGS-1:0] dma_free;
  logic [INT_TAGS-1:0] int_free;
  logic                int_found;
  logic [  ITAG_W-1:0] int_index;
  logic [  DTAG_W-1:0] dma_index;
  // found is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                alloc_found;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_dma_free
    assign dma_free[t] = (state[t] == TS_FREE);
  end

  for (genvar i = 0; i < INT_TAGS; i++) begin : g_int_free
    assign int_free[i] = (state[NUM_TAGS+i] == TS_FREE);
  end

  ebl_ffs2 #(
      .N    (NUM_TAGS),
      .GROUP(16)
  ) u_dma_ffs (
      .vec  (dma_free),
      .found(alloc_found),
      .idx  (dma_index)
  );

  ebl_ffs2 #(
      .N(INT_TAGS)
  ) u_int_ffs (
      .vec  (int_free),
      .found(int_found),
      .idx  (int_index)
  );

  assign alloc_tag = TAG_W'(dma_index);

  // ==========================================================================
  // Internal allocation
  // ==========================================================================

  logic [      1:0]             int_busy;
  logic [      1:0][FUNC_W-1:0] int_busy_func;
  logic [      1:0]             int_at_cap;
  logic [      1:0]             int_ready;
  logic                         int_prio;
  logic                         int_take;
  logic                         int_user;
  logic [TAG_W-1:0]             int_tag;
  logic [      1:0]             int_gnt_next;
  logic [   NF-1:0][ICNT_W-1:0] int_used;

  // The cap counts tags taken but not yet granted, so a request of the
  // other user waits here until the grant.
  always_comb begin
    for (int u = 0; u < 2; u++) begin
      int_at_cap[u] = (int_used[fi(int_req_func[u])] >= ICNT_W'(INT_TAG_CAP));
      int_ready[u]  = int_req_valid[u] && !int_busy[u] && !int_at_cap[u];
    end
    int_user = int_ready[1] && (int_prio || !int_ready[0]);
    int_take = int_ready[int_user] && int_found && !reset_quar;
    int_tag  = TAG_W'(NUM_TAGS) + TAG_W'(int_index);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_busy      <= '0;
      int_prio      <= 1'b0;
      int_ctx_valid <= 1'b0;
      int_gnt_next  <= '0;
      int_gnt       <= '0;
    end else begin
      int_ctx_valid <= int_take;
      int_gnt       <= int_gnt_next;
      int_gnt_next  <= '0;
      if (int_take) begin
        int_busy[int_user]      <= 1'b1;
        int_busy_func[int_user] <= int_req_func[int_user];
        int_prio                <= !int_user;
        int_gnt_next[int_user]  <= 1'b1;
      end
      for (int u = 0; u < 2; u++) begin
        if (int_gnt[u]) begin
          int_busy[u] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (int_take) begin
      int_ctx_tag  <= int_tag;
      int_ctx_dest <= int_user ? ITAG_INVAL : ITAG_WALK;
      int_ctx_func <= int_req_func[int_user];
      int_ctx_addr <= int_req_addr[int_user];
    end
    if (int_ctx_valid) begin
      int_gnt_tag <= int_ctx_tag;
    end
  end

  // ==========================================================================
  // Deadlines, function reset sweep and retire candidates
  // ==========================================================================

  logic [FUNC_W-1:0] sweep_func;
  logic              sweep_on;
  logic [  TAGS-1:0] retire_lane;
  logic [  TAGS-1:0] live;
  logic [  TAGS-1:0] expired;
  logic [  TAGS-1:0] swept;
  logic [  TAGS-1:0] quar_done;

  // One quiesced function is swept a cycle, in turn, for as long as it stays
  // quiesced, so a tag handed off during the reset is still caught.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_func <= '0;
    end else if (int'(sweep_func) >= NF - 1) begin
      sweep_func <= '0;
    end else begin
      sweep_func <= sweep_func + 1'b1;
    end
  end

  assign sweep_on = quiesce[fi(sweep_func)];

  for (genvar t = 0; t < TAGS; t++) begin : g_deadline
    logic [TICK_CNT_W-1:0] since;
    logic [TICK_CNT_W-1:0] since_issue;

    assign since_issue = age(tick_count, issue_stamp[t]);
    if (t < NUM_TAGS) begin : g_dma
      assign since = age(tick_count, accept_stamp[t]);
    end else begin : g_int
      assign since = since_issue;
    end

    assign live[t] = (state[t] == TS_RSV || state[t] == TS_SENT) && !retired[t] && !pending[t];
    assign expired[t] = live[t] && (since >= TICK_CNT_W'(TIMEOUT_TICKS));
    assign swept[t] = live[t] && sweep_on && (owner[t] == sweep_func);
    assign quar_done[t] = (state[t] == TS_QUAR) && !listed[t] &&
        (held[t] ? !retire_lane[t] : (since_issue >= TICK_CNT_W'(QUAR_TICKS)));
  end

  logic             retire_found;
  logic [TAG_W-1:0] retire_pick;
  logic             qexit_found;
  logic [TAG_W-1:0] qexit_tag;

  // a tag released in this cycle is no longer the manager's to retire
  logic [ TAGS-1:0] releasing;
  logic [ TAGS-1:0] retire_vec;

  always_comb begin
    releasing = '0;
    for (int s = 0; s < SEGS; s++) begin
      if (release_valid[s]) begin
        releasing[ti(release_tag[s])] = 1'b1;
      end
    end
    retire_vec = pending & ~releasing;
  end

  ebl_ffs2 #(
      .N    (TAGS),
      .IDX_W(TAG_W),
      .GROUP(32)
  ) u_retire_ffs (
      .vec  (retire_vec),
      .found(retire_found),
      .idx  (retire_pick)
  );

  ebl_ffs2 #(
      .N    (TAGS),
      .IDX_W(TAG_W),
      .GROUP(32)
  ) u_qexit_ffs (
      .vec  (quar_done),
      .found(qexit_found),
      .idx  (qexit_tag)
  );

  // ==========================================================================
  // Per-tag update
  // ==========================================================================

  logic [SEGS-1:0] release_free;
  logic [SEGS-1:0] release_hold;

  // A tag whose retire is still on its way to the buffer is held back from
  // the free pool until the retire has passed, so that the retire cannot
  // reach a new owner of the tag.
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      release_hold[s] = retire_lane[ti(release_tag[s])];
      release_free[s] = release_valid[s] && (state[ti(release_tag[s])] == TS_SENT) &&
          !release_quar[s] && !listed[ti(release_tag[s])] && !release_hold[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TAGS; t++) begin
        state[t] <= TS_FREE;
      end
      retired <= '0;
      pending <= '0;
      listed  <= '0;
      held    <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        // deadlines and resets
        if (expired[t]) begin
          pending[t] <= 1'b1;
          reason[t]  <= RET_TIMEOUT;
        end else if (swept[t]) begin
          pending[t] <= 1'b1;
          reason[t]  <= RET_FLR;
        end
      end

      // flush from the issue list and drops by internal users
      if (flush_valid) begin
        listed[ti(flush_tag)] <= 1'b0;
        if (live[ti(flush_tag)] && !releasing[ti(flush_tag)]) begin
          pending[ti(flush_tag)] <= 1'b1;
          reason[ti(flush_tag)]  <= RET_FLR;
        end
      end
      for (int u = 0; u < 2; u++) begin
        // a drop of a tag answered in this cycle or earlier is ignored
        if (int_drop_valid[u] && live[ti(int_drop_tag[u])] && !releasing[ti(int_drop_tag[u])]) begin
          pending[ti(int_drop_tag[u])] <= 1'b1;
          reason[ti(int_drop_tag[u])]  <= RET_STALE;
        end
      end

      // retire lane
      if (retire_found) begin
        pending[ti(retire_pick)] <= 1'b0;
        retired[ti(retire_pick)] <= 1'b1;
      end

      // hand-off and issue stamps
      if (sent_valid) begin
        listed[ti(sent_tag)]      <= 1'b0;
        issue_stamp[ti(sent_tag)] <= tick_count;
        if (state[ti(sent_tag)] == TS_RSV) begin
          state[ti(sent_tag)] <= TS_SENT;
        end
      end
      for (int s = 0; s < SEGS; s++) begin
        if (issue_valid[s] && state[ti(issue_tag[s])] != TS_FREE) begin
          issue_stamp[ti(issue_tag[s])] <= tick_count;
        end
      end

      // release, quarantined unless the terminating completion arrived
      for (int s = 0; s < SEGS; s++) begin
        if (release_valid[s]) begin
          pending[ti(release_tag[s])] <= 1'b0;
          retired[ti(release_tag[s])] <= 1'b0;
          state[ti(release_tag[s])]   <= release_free[s] ? TS_FREE : TS_QUAR;
          held[ti(release_tag[s])]    <= release_hold[s] && !release_quar[s];
        end
      end
      if (qexit_found) begin
        state[ti(qexit_tag)] <= TS_FREE;
        held[ti(qexit_tag)]  <= 1'b0;
      end

      // allocation
      if (alloc_valid) begin
        state[ti(alloc_tag)]                <= TS_RSV;
        listed[ti(alloc_tag)]               <= 1'b1;
        retired[ti(alloc_tag)]              <= 1'b0;
        pending[ti(alloc_tag)]              <= 1'b0;
        owner[ti(alloc_tag)]                <= alloc_func;
        accept_stamp[alloc_tag[DTAG_W-1:0]] <= alloc_stamp;
        issue_stamp[ti(alloc_tag)]          <= tick_count;
        epoch[alloc_tag[DTAG_W-1:0]]        <= alloc_epoch;
        nblocks[alloc_tag[DTAG_W-1:0]]      <= alloc_blocks;
      end
      if (int_take) begin
        state[ti(int_tag)]       <= TS_SENT;
        retired[ti(int_tag)]     <= 1'b0;
        pending[ti(int_tag)]     <= 1'b0;
        owner[ti(int_tag)]       <= int_req_func[int_user];
        issue_stamp[ti(int_tag)] <= tick_count;
      end
    end
  end

  // ==========================================================================
  // Retire lane
  // ==========================================================================

  // The buffer applies a retire RETIRE_LATENCY cycles after it leaves here.
  localparam int RETIRE_LATENCY = 3;

  logic [RETIRE_LATENCY-1:0]            lane_valid;
  logic [RETIRE_LATENCY-1:0][TAG_W-1:0] lane_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_valid <= 1'b0;
      lane_valid   <= '0;
    end else begin
      retire_valid <= retire_found;
      lane_valid   <= {lane_valid[RETIRE_LATENCY-2:0], retire_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (retire_found) begin
      retire_tag    <= retire_pick;
      retire_reason <= reason[ti(retire_pick)];
    end
    lane_tag <= {lane_tag[RETIRE_LATENCY-2:0], retire_tag};
  end

  always_comb begin
    retire_lane = '0;
    if (retire_valid) begin
      retire_lane[ti(retire_tag)] = 1'b1;
    end
    for (int k = 0; k < RETIRE_LATENCY; k++) begin
      if (lane_valid[k]) begin
        retire_lane[ti(lane_tag[k])] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Fence counts
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_dec <= '0;
    end else begin
      for (int s = 0; s < SEGS; s++) begin
        fence_dec[s] <= release_valid[s] && (int'(release_tag[s]) < NUM_TAGS) &&
            (state[ti(release_tag[s])] == TS_RSV || state[ti(release_tag[s])] == TS_SENT);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SEGS; s++) begin
      fence_func[s]  <= owner[ti(release_tag[s])];
      fence_epoch[s] <= epoch[release_tag[s][DTAG_W-1:0]];
    end
  end

  // ==========================================================================
  // Per-function usage
  // ==========================================================================

  logic [ NF-1:0][ TAG_W-1:0] tags_live;
  logic [ NF-1:0][ICNT_W-1:0] int_live;
  logic [TAG_W:0]             dma_freed;

  always_comb begin
    dma_freed = '0;
    for (int s = 0; s < SEGS; s++) begin
      if (release_free[s] && int'(release_tag[s]) < NUM_TAGS) begin
        dma_freed = dma_freed + 1'b1;
      end
    end
    if (qexit_found && int'(qexit_tag) < NUM_TAGS) begin
      dma_freed = dma_freed + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dtag_avail  <= (TAG_W + 1)'(NUM_TAGS);
      tags_used   <= '0;
      tags_live   <= '0;
      blocks_used <= '0;
      int_used    <= '0;
      int_live    <= '0;
      tags_freed  <= '0;
    end else begin
      dtag_avail <= dtag_avail + dma_freed - (rsv_commit ? (TAG_W + 1)'(rsv_tags) : '0);
      for (int f = 0; f < NF; f++) begin
        logic [ TAG_W-1:0] used_next;
        logic [ TAG_W-1:0] live_next;
        logic [      12:0] blocks_next;
        logic [ICNT_W-1:0] iused_next;
        logic [ICNT_W-1:0] ilive_next;
        logic              freed;
        used_next   = tags_used[f];
        live_next   = tags_live[f];
        blocks_next = blocks_used[f];
        iused_next  = int_used[f];
        ilive_next  = int_live[f];
        freed       = 1'b0;
        if (rsv_commit && rsv_func == FUNC_W'(f)) begin
          used_next   = used_next + TAG_W'(rsv_tags);
          live_next   = live_next + TAG_W'(rsv_tags);
          blocks_next = blocks_next + 13'(rsv_blocks);
        end
        if (int_take && int_req_func[int_user] == FUNC_W'(f)) begin
          iused_next = iused_next + 1'b1;
          ilive_next = ilive_next + 1'b1;
        end
        for (int s = 0; s < SEGS; s++) begin
          if (release_valid[s] && owner[ti(release_tag[s])] == FUNC_W'(f)) begin
            freed = 1'b1;
            if (int'(release_tag[s]) < NUM_TAGS) begin
              live_next   = live_next - 1'b1;
              blocks_next = blocks_next - 13'(nblocks[release_tag[s][DTAG_W-1:0]]);
              if (release_free[s]) begin
                used_next = used_next - 1'b1;
              end
            end else begin
              ilive_next = ilive_next - 1'b1;
              if (release_free[s]) begin
                iused_next = iused_next - 1'b1;
              end
            end
          end
        end
        if (qexit_found && owner[ti(qexit_tag)] == FUNC_W'(f)) begin
          freed = 1'b1;
          if (int'(qexit_tag) < NUM_TAGS) begin
            used_next = used_next - 1'b1;
          end else begin
            iused_next = iused_next - 1'b1;
          end
        end
        tags_used[f]   <= used_next;
        tags_live[f]   <= live_next;
        blocks_used[f] <= blocks_next;
        int_used[f]    <= iused_next;
        int_live[f]    <= ilive_next;
        tags_freed[f]  <= freed;
      end
    end
  end

  // A tag taken but not yet granted is left out of the full flag, so that
  // the user holds its request until the grant.
  always_comb begin
    for (int f = 0; f < NF; f++) begin
      logic [ICNT_W-1:0] granted;
      granted = int_used[f];
      for (int u = 0; u < 2; u++) begin
        if (int_busy[u] && int_busy_func[u] == FUNC_W'(f)) begin
          granted = granted - 1'b1;
        end
      end
      tags_busy[f]     = (tags_live[f] != '0) || (int_live[f] != '0);
      int_func_full[f] = (granted >= ICNT_W'(INT_TAG_CAP));
    end
  end

endmodule
