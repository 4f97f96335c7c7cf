// ============================================================================
// ebl_dma_tags.sv : tag pool, deadlines and quarantine
// ============================================================================

module ebl_dma_tags
  import ebl_pkg::*;
  import ebl_dma_pkg::*;
#(
    parameter int NF       = 33,
    parameter int NUM_TAGS = 512,
    parameter int ITAGS    = int_pool(NF)
) (
    input logic clk,
    input logic rst_n,

    input logic [TICK_CNT_W-1:0] tick_count,
    input logic [TICK_CNT_W-1:0] quar_count,
    input logic                  reset_quar,
    input logic                  link_up,
    input logic [        NF-1:0] quiesce,

    // whole-burst reservation
    input  logic                    rsv_commit,
    input  logic [      FUNC_W-1:0] rsv_func,
    input  logic [BURST_TAGS_W-1:0] rsv_tags,
    input  logic [BURST_BLKS_W-1:0] rsv_blocks,
    output logic [         TAG_W:0] dtag_avail,

    // DMA tag allocation
    input  logic                    alloc_valid,
    input  logic [      FUNC_W-1:0] alloc_func,
    input  logic [  TICK_CNT_W-1:0] alloc_stamp,
    input  logic                    alloc_epoch,
    input  logic [CHUNK_BLKS_W-1:0] alloc_blocks,
    output logic [       TAG_W-1:0] alloc_tag,

    // issue list hand-off and flush
    input logic             sent_valid,
    input logic [TAG_W-1:0] sent_tag,
    input logic             flush_valid,
    input logic [TAG_W-1:0] flush_tag,
    input logic             push_valid,
    input logic [TAG_W-1:0] push_tag,

    // Retires due
    output logic             stale_valid,
    output logic [TAG_W-1:0] stale_tag,

    // Reads taken or dropped
    input logic [SEGS-1:0]            issue_valid,
    input logic [SEGS-1:0]            issue_drop,
    input logic [SEGS-1:0][TAG_W-1:0] issue_tag,

    // Returned contexts
    input logic [SEGS-1:0]            release_valid,
    input logic [SEGS-1:0][TAG_W-1:0] release_tag,
    input logic [SEGS-1:0]            release_quar,

    // internal tag users, walker first
    input  logic [ITAG_USERS-1:0]                    int_req_valid,
    input  logic [ITAG_USERS-1:0]                    int_req_prefetch,
    input  logic [ITAG_USERS-1:0][       FUNC_W-1:0] int_req_func,
    input  logic [ITAG_USERS-1:0][LINE_OFFSET_W-1:0] int_req_addr,
    output logic [ITAG_USERS-1:0]                    int_gnt,
    output logic [     TAG_W-1:0]                    int_gnt_tag,
    input  logic [ITAG_USERS-1:0]                    int_drop_valid,
    input  logic [ITAG_USERS-1:0][        TAG_W-1:0] int_drop_tag,
    output logic [        NF-1:0]                    int_func_full,
    output logic [        NF-1:0]                    int_func_pf_full,
    input  logic [ITAG_USERS-1:0]                    int_tx_gnt_valid,
    input  logic [ITAG_USERS-1:0][        TAG_W-1:0] int_tx_gnt_tag,
    output logic [     ITAGS-1:0]                    int_due,

    // Internal tag context
    output logic                               int_ctx_valid,
    output logic           [        TAG_W-1:0] int_ctx_tag,
    output ebl_itag_dest_e                     int_ctx_dest,
    output logic           [       FUNC_W-1:0] int_ctx_func,
    output logic           [LINE_OFFSET_W-1:0] int_ctx_addr,

    // retire lane
    output logic                    retire_valid,
    output logic        [TAG_W-1:0] retire_tag,
    output ebl_retire_e             retire_reason,

    // Fence count release
    output logic [SEGS-1:0]             fence_dec,
    output logic [SEGS-1:0][FUNC_W-1:0] fence_func,
    output logic [SEGS-1:0]             fence_epoch,

    // per-function usage
    output logic [NF-1:0][      TAG_W-1:0] tags_used,
    output logic [NF-1:0][BLK_COUNT_W-1:0] blocks_used,
    output logic [NF-1:0]                  tags_busy,
    output logic [NF-1:0]                  tags_freed
);

  // ==========================================================================
  // Tag state
  // ==========================================================================

  localparam int TAGS   = NUM_TAGS + ITAGS;
  localparam int DTAG_W = $clog2(NUM_TAGS);
  localparam int ITAG_W = $clog2(ITAGS);
  localparam int ICNT_W = $clog2(INT_TAG_CAP + 1);

  tag_state_e  [    TAGS-1:0]                   state;
  logic        [    TAGS-1:0]                   retired;
  logic        [    TAGS-1:0]                   pending;
  logic        [    TAGS-1:0]                   listed;
  logic        [    TAGS-1:0]                   pushed;
  logic        [    TAGS-1:0]                   told;
  logic        [    TAGS-1:0]                   held;
  logic        [    TAGS-1:0]                   dropped;
  logic        [    TAGS-1:0]                   aged;
  logic        [    TAGS-1:0]                   quar_aged;
  ebl_retire_e [    TAGS-1:0]                   reason;
  logic        [    TAGS-1:0][      FUNC_W-1:0] owner;
  logic        [NUM_TAGS-1:0][  TICK_CNT_W-1:0] accept_stamp;
  logic        [    TAGS-1:0][  TICK_CNT_W-1:0] issue_stamp;
  logic        [   ITAGS-1:0][  TICK_CNT_W-1:0] int_stamp;
  logic        [NUM_TAGS-1:0]                   epoch;
  logic        [NUM_TAGS-1:0][CHUNK_BLKS_W-1:0] nblocks;

  localparam int              TIDX_W   = $clog2(TAGS);
  localparam logic [TAGS-1:0] DMA_TAGS = {{ITAGS{1'b0}}, {NUM_TAGS{1'b1}}};

  localparam int FIDX_W = (NF > 1) ? $clog2(NF) : 1;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FIDX_W-1:0] fi(input logic [FUNC_W-1:0] f);
    return ({1'b0, f} < (FUNC_W + 1)'(NF)) ? FIDX_W'(f) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Index helpers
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
  logic [   ITAGS-1:0] int_free;
  logic [  ITAG_W-1:0] int_index;
  logic [  DTAG_W-1:0] dma_index;
  // Only the bound checker reads found.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                alloc_found;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_dma_free
    assign dma_free[t] = (state[t] == TS_FREE);
  end

  for (genvar i = 0; i < ITAGS; i++) begin : g_int_free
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

  assign alloc_tag = TAG_W'(dma_index);

  // ==========================================================================
  // Internal allocation
  // ==========================================================================

  logic                              int_take;
  logic [     TAG_W-1:0]             int_tag;
  logic [    FUNC_W-1:0]             int_take_func;
  logic                              int_cancel;
  logic [ITAG_USERS-1:0][ TAG_W-1:0] int_busy_tag;
  logic [ITAG_USERS-1:0]             int_busy_live;
  logic [     TAG_W-1:0]             int_cancel_tag;
  logic [        SEGS:0]             int_put;
  logic [        SEGS:0][FUNC_W-1:0] int_put_func;
  logic [        SEGS:0]             int_put_uncounted;
  logic                              int_uncount;
  logic [    FUNC_W-1:0]             int_uncount_func;
  logic [      SEGS-1:0]             int_rel;
  logic [      SEGS-1:0][FUNC_W-1:0] int_rel_func;
  logic [        NF-1:0][ICNT_W-1:0] int_used;
  logic [        NF-1:0]             int_live_func;

  ebl_dma_itags #(
      .NF      (NF),
      .NUM_TAGS(NUM_TAGS),
      .ITAGS   (ITAGS),
      .ITAG_W  (ITAG_W),
      .ICNT_W  (ICNT_W)
  ) u_itags (
      .clk          (clk),
      .rst_n        (rst_n),
      .reset_quar   (reset_quar),
      .req_valid    (int_req_valid),
      .req_prefetch (int_req_prefetch),
      .req_func     (int_req_func),
      .req_addr     (int_req_addr),
      .gnt          (int_gnt),
      .gnt_tag      (int_gnt_tag),
      .func_full    (int_func_full),
      .func_pf_full (int_func_pf_full),
      .pool_free    (int_free),
      .take         (int_take),
      .take_index   (int_index),
      .take_tag     (int_tag),
      .take_func    (int_take_func),
      .busy_tag     (int_busy_tag),
      .busy_live    (int_busy_live),
      .cancel_valid (int_cancel),
      .cancel_tag   (int_cancel_tag),
      .ctx_valid    (int_ctx_valid),
      .ctx_tag      (int_ctx_tag),
      .ctx_dest     (int_ctx_dest),
      .ctx_func     (int_ctx_func),
      .ctx_addr     (int_ctx_addr),
      .put_valid    (int_put),
      .put_func     (int_put_func),
      .put_uncounted(int_put_uncounted),
      .rel_valid    (int_rel),
      .rel_func     (int_rel_func),
      .uncount_valid(int_uncount),
      .uncount_func (int_uncount_func),
      .int_used     (int_used),
      .int_live_func(int_live_func)
  );

  for (genvar u = 0; u < ITAG_USERS; u++) begin : g_busy_live
    assign int_busy_live[u] = (state[ti(int_busy_tag[u])] == TS_SENT) &&
        !pending[ti(int_busy_tag[u])] && !retired[ti(int_busy_tag[u])];
  end

  // ==========================================================================
  // Internal reads between grant and issue
  // ==========================================================================

  // An internal tag is listed from its read's transmit grant until the
  // controller accepts the read. A user lowers its transmit ready one cycle
  // after it sees the tag due and reports a grant two cycles after it, so a
  // pending internal tag waits three cycles before its retire can be picked.
  // By then every grant given before the user saw it due has listed it.
  localparam int                  SETTLE_W = 2;
  localparam logic [SETTLE_W-1:0] SETTLED  = SETTLE_W'(3);

  logic [ITAGS-1:0][SETTLE_W-1:0] settle;
  logic [ TAGS-1:0]               settled;

  for (genvar i = 0; i < ITAGS; i++) begin : g_settle
    always_ff @(posedge clk) begin
      if (!rst_n || !pending[NUM_TAGS+i]) begin
        settle[i] <= '0;
      end else if (settle[i] != SETTLED) begin
        settle[i] <= settle[i] + 1'b1;
      end
    end

    assign settled[NUM_TAGS+i] = (settle[i] == SETTLED);
    assign int_due[i] = aged[NUM_TAGS+i] || pending[NUM_TAGS+i] || retired[NUM_TAGS+i];
  end

  assign settled[NUM_TAGS-1:0] = '1;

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

  // A function is in the reset of a link down from the fall of link_up until
  // its quiesce ends, so a read dropped after the link is back still counts.
  logic [NF-1:0] link_reset;
  logic [NF-1:0] link_retire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_reset <= '0;
    end else begin
      link_reset <= quiesce & link_retire;
    end
  end

  assign link_retire = link_reset | {NF{!link_up}};

  // stamps written in this cycle
  logic [TAGS-1:0] accept_write;
  logic [TAGS-1:0] issue_write;

  always_comb begin
    accept_write = '0;
    issue_write  = '0;
    if (alloc_valid) begin
      accept_write[ti(alloc_tag)] = 1'b1;
      issue_write[ti(alloc_tag)]  = 1'b1;
    end
    if (int_take) begin
      issue_write[ti(int_tag)] = 1'b1;
    end
    if (sent_valid) begin
      issue_write[ti(sent_tag)] = 1'b1;
    end
    for (int s = 0; s < SEGS; s++) begin
      if (issue_valid[s]) begin
        issue_write[ti(issue_tag[s])] = 1'b1;
      end
    end
  end

  // The age compares are registered per tag, so the tick count reaches no
  // further than these flops. A deadline is seen one cycle after its tick,
  // and a compare against a stamp written in the same cycle is discarded.
  // Issue stamps count quarantine ticks, and internal deadlines have stamps
  // of their own on the deadline tick.
  for (genvar t = 0; t < TAGS; t++) begin : g_deadline
    logic [TICK_CNT_W-1:0] since;
    logic [TICK_CNT_W-1:0] since_issue;

    assign since_issue = age(quar_count, issue_stamp[t]);
    if (t < NUM_TAGS) begin : g_dma
      assign since = age(tick_count, accept_stamp[t]);
    end else begin : g_int
      assign since = age(tick_count, int_stamp[t-NUM_TAGS]);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        aged[t]      <= 1'b0;
        quar_aged[t] <= 1'b0;
      end else begin
        aged[t] <= !accept_write[t] && !(t >= NUM_TAGS && issue_write[t]) &&
            (since >= TICK_CNT_W'(TIMEOUT_TICKS));
        quar_aged[t] <= !issue_write[t] && (since_issue >= TICK_CNT_W'(QUAR_TICKS));
      end
    end

    assign live[t] = (state[t] == TS_RSV || state[t] == TS_SENT) && !retired[t] && !pending[t];
    assign expired[t] = live[t] && aged[t];
    assign swept[t] = live[t] && sweep_on && (owner[t] == sweep_func);
    // An expired quarantine still waits for a retire on the lane.
    assign quar_done[t] = (state[t] == TS_QUAR) && !listed[t] && !retire_lane[t] &&
        (held[t] || quar_aged[t]);
  end

  logic              retire_found;
  logic [ TAG_W-1:0] retire_pick;
  logic              retire_listed;
  logic              qexit_found;
  logic [ TAG_W-1:0] qexit_tag;

  // A tag released in this cycle is not retired by the manager.
  logic [  TAGS-1:0] releasing;
  logic              qexit_q;
  logic [ TAG_W-1:0] qexit_tag_q;
  logic [FUNC_W-1:0] qexit_owner_q;
  logic [  TAGS-1:0] retire_vec;

  always_comb begin
    releasing = '0;
    for (int s = 0; s < SEGS; s++) begin
      if (release_valid[s]) begin
        releasing[ti(release_tag[s])] = 1'b1;
      end
    end
    // A listed tag is retired only once it is off its issue list. The list
    // is told once, after the push, and drops the tag at its head, so a
    // retired tag never sends its memory read nor releases its count early.
    // An internal tag gets no notice and waits for its read to leave.
    retire_vec = pending & settled & (~listed | (pushed & ~told & DMA_TAGS));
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
  logic [ITAG_USERS-1:0] int_report;

  // A tag whose retire is still on its way to the buffer, or may be picked
  // in this cycle, is held back from the free pool until the retire has
  // passed, so that the retire cannot reach a new owner of the tag.
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      release_hold[s] = retire_lane[ti(release_tag[s])] || pending[ti(release_tag[s])];
      release_free[s] = release_valid[s] && (state[ti(release_tag[s])] == TS_SENT) &&
          !release_quar[s] && !listed[ti(release_tag[s])] && !release_hold[s];
    end
    for (int u = 0; u < ITAG_USERS; u++) begin
      int_report[u] = int_tx_gnt_valid[u] && (state[ti(int_tx_gnt_tag[u])] == TS_SENT) &&
          !releasing[ti(int_tx_gnt_tag[u])];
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
      pushed  <= '0;
      told    <= '0;
      held    <= '0;
      dropped <= '0;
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

      // Flushes and internal drops
      if (flush_valid) begin
        listed[ti(flush_tag)] <= 1'b0;
        if (live[ti(flush_tag)] && !releasing[ti(flush_tag)]) begin
          pending[ti(flush_tag)] <= 1'b1;
          reason[ti(flush_tag)]  <= RET_FLR;
        end
      end
      // A drop only tells the buffer that the line is unwanted. The tag stays
      // live, so it still times out, and it is freed without quarantine when
      // its terminating completion arrives.
      for (int u = 0; u < ITAG_USERS; u++) begin
        if (int_drop_valid[u] && live[ti(int_drop_tag[u])] && !dropped[ti(int_drop_tag[u])] &&
            !releasing[ti(int_drop_tag[u])]) begin
          pending[ti(int_drop_tag[u])] <= 1'b1;
          dropped[ti(int_drop_tag[u])] <= 1'b1;
          reason[ti(int_drop_tag[u])]  <= RET_STALE;
        end
      end
      // A withheld grant cancels its tag even when the reset sweep marked it
      // pending a cycle earlier, because no unit holds the tag. The cancel
      // comes before the tag is settled, so its reason is the one retired.
      if (int_cancel && state[ti(int_cancel_tag)] == TS_SENT &&
          !retired[ti(int_cancel_tag)]) begin
        pending[ti(int_cancel_tag)] <= 1'b1;
        reason[ti(int_cancel_tag)]  <= RET_CANCEL;
      end

      if (push_valid) begin
        pushed[ti(push_tag)] <= 1'b1;
      end

      // Retire lane or notice
      if (retire_found) begin
        if (retire_listed) begin
          told[ti(retire_pick)] <= 1'b1;
        end else begin
          pending[ti(retire_pick)] <= 1'b0;
          retired[ti(retire_pick)] <= (reason[ti(retire_pick)] != RET_STALE);
        end
      end

      // hand-off and issue stamps
      if (sent_valid) begin
        listed[ti(sent_tag)]      <= 1'b0;
        issue_stamp[ti(sent_tag)] <= quar_count;
        if (state[ti(sent_tag)] == TS_RSV) begin
          state[ti(sent_tag)] <= TS_SENT;
        end
      end
      for (int s = 0; s < SEGS; s++) begin
        if (issue_valid[s] && state[ti(issue_tag[s])] != TS_FREE) begin
          issue_stamp[ti(issue_tag[s])] <= quar_count;
        end
      end

      // Internal reads
      for (int u = 0; u < ITAG_USERS; u++) begin
        if (int_report[u]) begin
          listed[ti(int_tx_gnt_tag[u])] <= 1'b1;
        end
      end
      for (int s = 0; s < SEGS; s++) begin
        if (issue_valid[s] && (int'(issue_tag[s]) >= NUM_TAGS)) begin
          listed[ti(issue_tag[s])] <= 1'b0;
        end
      end

      // A read dropped at a link down or a BME fall is never sent, so its
      // tag is retired through quarantine like a reset. An internal tag also
      // leaves the list.
      for (int s = 0; s < SEGS; s++) begin
        if (issue_drop[s]) begin
          if (int'(issue_tag[s]) >= NUM_TAGS) begin
            listed[ti(issue_tag[s])] <= 1'b0;
          end
          if (live[ti(issue_tag[s])] && !releasing[ti(issue_tag[s])]) begin
            pending[ti(issue_tag[s])] <= 1'b1;
            reason[ti(issue_tag[s])]  <= RET_FLR;
          end
        end
      end

      // Release, quarantined unless completed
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
        pushed[ti(alloc_tag)]               <= 1'b0;
        told[ti(alloc_tag)]                 <= 1'b0;
        retired[ti(alloc_tag)]              <= 1'b0;
        pending[ti(alloc_tag)]              <= 1'b0;
        owner[ti(alloc_tag)]                <= alloc_func;
        accept_stamp[alloc_tag[DTAG_W-1:0]] <= alloc_stamp;
        issue_stamp[ti(alloc_tag)]          <= quar_count;
        epoch[alloc_tag[DTAG_W-1:0]]        <= alloc_epoch;
        nblocks[alloc_tag[DTAG_W-1:0]]      <= alloc_blocks;
      end
      if (int_take) begin
        state[ti(int_tag)]       <= TS_SENT;
        listed[ti(int_tag)]      <= 1'b0;
        retired[ti(int_tag)]     <= 1'b0;
        pending[ti(int_tag)]     <= 1'b0;
        dropped[ti(int_tag)]     <= 1'b0;
        owner[ti(int_tag)]       <= int_take_func;
        issue_stamp[ti(int_tag)] <= quar_count;
      end
    end
  end

  // Internal deadline stamps
  always_ff @(posedge clk) begin
    for (int i = 0; i < ITAGS; i++) begin
      if (issue_write[NUM_TAGS+i]) begin
        int_stamp[i] <= tick_count;
      end
    end
  end

  // ==========================================================================
  // Internal tags retired by a link down
  // ==========================================================================

  // A function reset retire of a link down is marked in by_link. Its tag
  // leaves the function's cap when the retire leaves on the lane and stays
  // uncounted until it is taken again.
  logic [ ITAGS-1:0] by_link;
  logic [ ITAGS-1:0] uncounted;
  logic [  SEGS-1:0] drop_retire;
  logic [  SEGS-1:0] drop_link;
  logic              retire_uncount;
  logic [FUNC_W-1:0] retire_owner;
  logic              qexit_uncounted_q;

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      drop_retire[s] = issue_drop[s] && live[ti(issue_tag[s])] && !releasing[ti(issue_tag[s])];
      drop_link[s]   = link_retire[fi(owner[ti(issue_tag[s])])];
    end
  end

  for (genvar i = 0; i < ITAGS; i++) begin : g_by_link
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        by_link[i] <= 1'b0;
      end else begin
        if (swept[NUM_TAGS+i] && !expired[NUM_TAGS+i]) begin
          by_link[i] <= link_retire[fi(sweep_func)];
        end
        for (int s = 0; s < SEGS; s++) begin
          if (drop_retire[s] && issue_tag[s] == TAG_W'(NUM_TAGS + i)) begin
            by_link[i] <= drop_link[s];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_uncount <= 1'b0;
      uncounted      <= '0;
    end else begin
      retire_uncount <= retire_found && !retire_listed && (int'(retire_pick) >= NUM_TAGS) &&
          (reason[ti(retire_pick)] == RET_FLR) && by_link[retire_pick[ITAG_W-1:0]];
      if (retire_uncount) begin
        uncounted[retire_tag[ITAG_W-1:0]] <= 1'b1;
      end
      if (int_take) begin
        uncounted[int_index] <= 1'b0;
      end
    end
  end

  assign int_uncount      = retire_uncount;
  assign int_uncount_func = retire_owner;

  // ==========================================================================
  // Retire lane
  // ==========================================================================

  // The buffer applies a retire RETIRE_LATENCY cycles after it leaves here.
  localparam int RETIRE_LATENCY = 3;

  logic [RETIRE_LATENCY-1:0]            lane_valid;
  logic [RETIRE_LATENCY-1:0][TAG_W-1:0] lane_tag;

  assign retire_listed = listed[ti(retire_pick)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_valid <= 1'b0;
      stale_valid  <= 1'b0;
      lane_valid   <= '0;
    end else begin
      retire_valid <= retire_found && !retire_listed;
      stale_valid  <= retire_found && retire_listed;
      lane_valid   <= {lane_valid[RETIRE_LATENCY-2:0], retire_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (retire_found) begin
      retire_tag    <= retire_pick;
      retire_reason <= reason[ti(retire_pick)];
      retire_owner  <= owner[ti(retire_pick)];
    end
    lane_tag <= {lane_tag[RETIRE_LATENCY-2:0], retire_tag};
  end

  assign stale_tag = retire_tag;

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

  // A tag leaving quarantine is counted free a cycle after its state, which
  // keeps the owner look-up off the search path and only ever undercounts.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qexit_q <= 1'b0;
    end else begin
      qexit_q <= qexit_found;
    end
  end

  always_ff @(posedge clk) begin
    if (qexit_found) begin
      qexit_tag_q       <= qexit_tag;
      qexit_owner_q     <= owner[ti(qexit_tag)];
      qexit_uncounted_q <= uncounted[qexit_tag[ITAG_W-1:0]];
    end
  end

  logic [ NF-1:0][TAG_W-1:0] tags_live;
  logic [TAG_W:0]            dma_freed;
  logic                      qexit_dma;

  assign qexit_dma = qexit_q && (int'(qexit_tag_q) < NUM_TAGS);

  always_comb begin
    dma_freed = '0;
    for (int s = 0; s < SEGS; s++) begin
      if (release_free[s] && int'(release_tag[s]) < NUM_TAGS) begin
        dma_freed = dma_freed + 1'b1;
      end
    end
    if (qexit_dma) begin
      dma_freed = dma_freed + 1'b1;
    end
  end

  // Returned tags and contexts
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      int_put[s]           = release_free[s] && (int'(release_tag[s]) >= NUM_TAGS);
      int_put_func[s]      = owner[ti(release_tag[s])];
      int_put_uncounted[s] = uncounted[release_tag[s][ITAG_W-1:0]];
      int_rel[s]           = release_valid[s] && (int'(release_tag[s]) >= NUM_TAGS);
      int_rel_func[s]      = owner[ti(release_tag[s])];
    end
    int_put[SEGS]           = qexit_q && !qexit_dma;
    int_put_func[SEGS]      = qexit_owner_q;
    int_put_uncounted[SEGS] = qexit_uncounted_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dtag_avail  <= (TAG_W + 1)'(NUM_TAGS);
      tags_used   <= '0;
      tags_live   <= '0;
      blocks_used <= '0;
      tags_freed  <= '0;
    end else begin
      dtag_avail <= dtag_avail + dma_freed - (rsv_commit ? (TAG_W + 1)'(rsv_tags) : '0);
      for (int f = 0; f < NF; f++) begin
        logic [      TAG_W-1:0] used_next;
        logic [      TAG_W-1:0] live_next;
        logic [BLK_COUNT_W-1:0] blocks_next;
        logic                   freed;
        used_next   = tags_used[f];
        live_next   = tags_live[f];
        blocks_next = blocks_used[f];
        freed       = 1'b0;
        if (rsv_commit && rsv_func == FUNC_W'(f)) begin
          used_next   = used_next + TAG_W'(rsv_tags);
          live_next   = live_next + TAG_W'(rsv_tags);
          blocks_next = blocks_next + BLK_COUNT_W'(rsv_blocks);
        end
        for (int s = 0; s < SEGS; s++) begin
          if (release_valid[s] && owner[ti(release_tag[s])] == FUNC_W'(f)) begin
            freed = 1'b1;
            if (int'(release_tag[s]) < NUM_TAGS) begin
              live_next   = live_next - 1'b1;
              blocks_next = blocks_next - BLK_COUNT_W'(nblocks[release_tag[s][DTAG_W-1:0]]);
              if (release_free[s]) begin
                used_next = used_next - 1'b1;
              end
            end
          end
        end
        if (qexit_q && qexit_owner_q == FUNC_W'(f)) begin
          freed = 1'b1;
          if (qexit_dma) begin
            used_next = used_next - 1'b1;
          end
        end
        tags_used[f]   <= used_next;
        tags_live[f]   <= live_next;
        blocks_used[f] <= blocks_next;
        tags_freed[f]  <= freed;
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      tags_busy[f] = (tags_live[f] != '0) || int_live_func[f];
    end
  end

endmodule
