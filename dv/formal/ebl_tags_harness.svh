// ============================================================================
// ebl_tags_harness.svh : tag pool, its shadow, contracts and invariants
// ============================================================================

  import ebl_pkg::*;
#(
    parameter int NF       = 2,
    parameter int NUM_TAGS = 2,
    parameter int ITAGS    = 2
) (
    input logic clk,
    input logic rst_n,

    input logic          tick_step,
    input logic          quar_step,
    input logic          link_up,
    input logic [NF-1:0] quiesce,

    input logic              rsv_commit,
    input logic [FUNC_W-1:0] rsv_func,
    input logic [       5:0] rsv_tags,
    input logic [       6:0] rsv_blocks,

    input logic                  alloc_valid,
    input logic [    FUNC_W-1:0] alloc_func,
    input logic [TICK_CNT_W-1:0] alloc_stamp,
    input logic                  alloc_epoch,
    input logic [           3:0] alloc_blocks,

    input logic             sent_valid,
    input logic [TAG_W-1:0] sent_tag,
    input logic             flush_valid,
    input logic [TAG_W-1:0] flush_tag,
    input logic             push_valid,
    input logic [TAG_W-1:0] push_tag,

    input logic [SEGS-1:0]            issue_valid,
    input logic [SEGS-1:0]            issue_drop,
    input logic [SEGS-1:0][TAG_W-1:0] issue_tag,

    input logic [SEGS-1:0]            release_valid,
    input logic [SEGS-1:0][TAG_W-1:0] release_tag,
    input logic [SEGS-1:0]            release_quar,

    input logic [1:0]             int_req_valid,
    input logic [1:0]             int_req_prefetch,
    input logic [1:0][FUNC_W-1:0] int_req_func,
    input logic [1:0][       6:0] int_req_addr,
    input logic [1:0]             int_drop_valid,
    input logic [1:0][ TAG_W-1:0] int_drop_tag,
    input logic [1:0]             tx_grant_valid,
    input logic [1:0][ TAG_W-1:0] tx_grant_tag
);

  localparam int TAGS = NUM_TAGS + ITAGS;
  localparam int RETIRE_LATENCY = 3;
  localparam int AGE_W = $clog2(QUAR_TICKS + 1);
  localparam int TIDX_W = $clog2(TAGS);

  localparam logic [1:0] TS_FREE = 2'd0;
  localparam logic [1:0] TS_RSV = 2'd1;
  localparam logic [1:0] TS_SENT = 2'd2;
  localparam logic [1:0] TS_QUAR = 2'd3;

  // ==========================================================================
  // Reset at the start
  // ==========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Ticks and reset quarantine
  // ==========================================================================

  // The quarantine tick steps apart from the deadline tick, as it does
  // after a write that lowers the timeout.
  logic [TICK_CNT_W-1:0] tick_count;
  logic [TICK_CNT_W-1:0] quar_count;
  logic [     AGE_W-1:0] reset_age;
  logic                  reset_quar;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= '0;
      quar_count <= '0;
      reset_age  <= '0;
    end else begin
      tick_count <= tick_count + TICK_CNT_W'(tick_step);
      quar_count <= quar_count + TICK_CNT_W'(quar_step);
      if (quar_step && reset_age < AGE_W'(QUAR_TICKS)) begin
        reset_age <= reset_age + 1'b1;
      end
    end
  end

  assign reset_quar = (reset_age < AGE_W'(QUAR_TICKS));

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic [               TAG_W:0]             dtag_avail;
  logic [           TAG_W-1:0]               alloc_tag;
  logic [                 1:0]               int_gnt;
  logic [           TAG_W-1:0]               int_gnt_tag;
  logic [              NF-1:0]               int_func_full;
  logic [              NF-1:0]               int_func_pf_full;
  logic [                 1:0]               int_tx_gnt_valid;
  logic [                 1:0][ TAG_W-1:0]   int_tx_gnt_tag;
  logic [           ITAGS-1:0]               int_due;
  logic                                      int_ctx_valid;
  logic [           TAG_W-1:0]               int_ctx_tag;
  ebl_itag_dest_e                            int_ctx_dest;
  logic [          FUNC_W-1:0]               int_ctx_func;
  logic [                 6:0]               int_ctx_addr;
  logic                                      retire_valid;
  logic [           TAG_W-1:0]               retire_tag;
  logic                                      stale_valid;
  logic [           TAG_W-1:0]               stale_tag;
  ebl_retire_e                               retire_reason;
  logic [            SEGS-1:0]               fence_dec;
  logic [            SEGS-1:0][FUNC_W-1:0]   fence_func;
  logic [            SEGS-1:0]               fence_epoch;
  logic [              NF-1:0][ TAG_W-1:0]   tags_used;
  logic [              NF-1:0][      12:0]   blocks_used;
  logic [              NF-1:0]               tags_busy;
  logic [              NF-1:0]               tags_freed;

  ebl_dma_tags #(
      .NF      (NF),
      .NUM_TAGS(NUM_TAGS),
      .ITAGS   (ITAGS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .tick_count      (tick_count),
      .quar_count      (quar_count),
      .reset_quar      (reset_quar),
      .link_up         (link_up),
      .quiesce         (quiesce),
      .rsv_commit      (rsv_commit),
      .rsv_func        (rsv_func),
      .rsv_tags        (rsv_tags),
      .rsv_blocks      (rsv_blocks),
      .dtag_avail      (dtag_avail),
      .alloc_valid     (alloc_valid),
      .alloc_func      (alloc_func),
      .alloc_stamp     (alloc_stamp),
      .alloc_epoch     (alloc_epoch),
      .alloc_blocks    (alloc_blocks),
      .alloc_tag       (alloc_tag),
      .sent_valid      (sent_valid),
      .sent_tag        (sent_tag),
      .flush_valid     (flush_valid),
      .flush_tag       (flush_tag),
      .push_valid      (push_valid),
      .push_tag        (push_tag),
      .stale_valid     (stale_valid),
      .stale_tag       (stale_tag),
      .issue_valid     (issue_valid),
      .issue_drop      (issue_drop),
      .issue_tag       (issue_tag),
      .release_valid   (release_valid),
      .release_tag     (release_tag),
      .release_quar    (release_quar),
      .int_req_valid   (int_req_valid),
      .int_req_prefetch(int_req_prefetch),
      .int_req_func    (int_req_func),
      .int_req_addr    (int_req_addr),
      .int_gnt         (int_gnt),
      .int_gnt_tag     (int_gnt_tag),
      .int_drop_valid  (int_drop_valid),
      .int_drop_tag    (int_drop_tag),
      .int_func_full   (int_func_full),
      .int_func_pf_full(int_func_pf_full),
      .int_tx_gnt_valid(int_tx_gnt_valid),
      .int_tx_gnt_tag  (int_tx_gnt_tag),
      .int_due         (int_due),
      .int_ctx_valid   (int_ctx_valid),
      .int_ctx_tag     (int_ctx_tag),
      .int_ctx_dest    (int_ctx_dest),
      .int_ctx_func    (int_ctx_func),
      .int_ctx_addr    (int_ctx_addr),
      .retire_valid    (retire_valid),
      .retire_tag      (retire_tag),
      .retire_reason   (retire_reason),
      .fence_dec       (fence_dec),
      .fence_func      (fence_func),
      .fence_epoch     (fence_epoch),
      .tags_used       (tags_used),
      .blocks_used     (blocks_used),
      .tags_busy       (tags_busy),
      .tags_freed      (tags_freed)
  );

  // ==========================================================================
  // Shadow of every tag
  // ==========================================================================

  // out: allocated and not yet released by the buffer
  // quar: released with quarantine and not allocated since
  // age: quarantine ticks since the last issue, held at QUAR_TICKS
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
  logic [TAGS-1:0]            int_issued;
  logic [TAGS-1:0]            int_dropped;
  logic [TAGS-1:0]            reported;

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
      int_issued[t] = 1'b0;
      int_dropped[t] = 1'b0;
      reported[t] = 1'b0;
      for (int u = 0; u < 2; u++) begin
        if (int_tx_gnt_valid[u] && int_tx_gnt_tag[u] == TAG_W'(t)) begin
          reported[t] = 1'b1;
        end
      end
      for (int s = 0; s < SEGS; s++) begin
        if (issue_valid[s] && issue_tag[s] == TAG_W'(t)) begin
          issued[t]     = 1'b1;
          int_issued[t] = (t >= NUM_TAGS);
        end
        if (issue_drop[s] && issue_tag[s] == TAG_W'(t)) begin
          int_dropped[t] = (t >= NUM_TAGS);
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
          age[t] <= AGE_W'(quar_step);
        end else if (quar_step && age[t] < AGE_W'(QUAR_TICKS)) begin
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
        if (t >= NUM_TAGS) begin
          if (taken[t] || int_issued[t] || int_dropped[t]) begin
            listed[t] <= 1'b0;
          end else if (reported[t] && out[t] && !released[t]) begin
            listed[t] <= 1'b1;
          end
        end
      end
      lane_valid <= {lane_valid[RETIRE_LATENCY-2:0], retire_valid};
      lane_tag   <= {lane_tag[RETIRE_LATENCY-2:0], retire_tag};
      rsv_left   <= rsv_left + (rsv_commit ? rsv_tags : '0) - 6'(alloc_valid);
    end
  end

  // ==========================================================================
  // Internal reads of the users
  // ==========================================================================

  // The transmit arbiter grants an internal read only while its user has not
  // seen the tag due in the cycle before, once per take, and the user reports
  // the grant two cycles later. in_flight: granted and not yet accepted by
  // the controller.
  localparam int REPORT_LATENCY = 2;

  logic [         ITAGS-1:0]                 due_seen;
  logic [          TAGS-1:0]                 granted_read;
  logic [          TAGS-1:0]                 in_flight;
  logic [REPORT_LATENCY-1:0][1:0]            report_valid;
  logic [REPORT_LATENCY-1:0][1:0][TAG_W-1:0] report_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_seen     <= '0;
      granted_read <= '0;
      in_flight    <= '0;
      report_valid <= '0;
    end else begin
      due_seen     <= int_due;
      report_valid <= {report_valid[REPORT_LATENCY-2:0], tx_grant_valid};
      for (int t = 0; t < TAGS; t++) begin
        for (int u = 0; u < 2; u++) begin
          if (tx_grant_valid[u] && tx_grant_tag[u] == TAG_W'(t)) begin
            granted_read[t] <= 1'b1;
            in_flight[t]    <= 1'b1;
          end
        end
        if (int_issued[t] || int_dropped[t]) begin
          in_flight[t] <= 1'b0;
        end
        if (taken[t]) begin
          granted_read[t] <= 1'b0;
          in_flight[t]    <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    report_tag <= {report_tag[REPORT_LATENCY-2:0], tx_grant_tag};
  end

  assign int_tx_gnt_valid = report_valid[REPORT_LATENCY-1];
  assign int_tx_gnt_tag   = report_tag[REPORT_LATENCY-1];

  always_comb begin
    if (rst_n && started) begin
      for (int u = 0; u < 2; u++) begin
        assume (!tx_grant_valid[u] || (int'(tx_grant_tag[u]) >= NUM_TAGS &&
            int'(tx_grant_tag[u]) < TAGS && out[tx_grant_tag[u][TIDX_W-1:0]] &&
            !released[tx_grant_tag[u][TIDX_W-1:0]] &&
            !granted_read[tx_grant_tag[u][TIDX_W-1:0]] &&
            !due_seen[TIDX_W'(tx_grant_tag[u]) - TIDX_W'(NUM_TAGS)]));
      end
      assume (!(&tx_grant_valid && tx_grant_tag[0] == tx_grant_tag[1]));
    end
  end

  // ==========================================================================
  // Grant window of the internal tags
  // ==========================================================================

  // A tag taken for a user is granted to it two cycles later or never.
  // window: taken one or two cycles ago, the grant cycle last
  // granted: granted to its user since its last take
  // retired_once: retired other than as stale since its last take
  // owed: taken, past its grant cycle without a grant, and not yet retired
  localparam int GRANT_LATENCY = 2;

  logic [GRANT_LATENCY-1:0]            window_valid;
  logic [GRANT_LATENCY-1:0][TAG_W-1:0] window_tag;
  logic [GRANT_LATENCY-1:0]            window_user;
  logic [         TAGS-1:0]            in_window;
  logic [         TAGS-1:0]            granted;
  logic [         TAGS-1:0]            retired_once;
  logic [         TAGS-1:0]            owed;

  always_comb begin
    in_window = '0;
    for (int k = 0; k < GRANT_LATENCY; k++) begin
      if (window_valid[k] && int'(window_tag[k]) < TAGS) begin
        in_window[window_tag[k][TIDX_W-1:0]] = 1'b1;
      end
    end
    for (int t = 0; t < TAGS; t++) begin
      owed[t] = (t >= NUM_TAGS) && out[t] && !in_window[t] && !granted[t] && !retired_once[t];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_valid <= '0;
      granted      <= '0;
      retired_once <= '0;
    end else begin
      window_valid <= {window_valid[GRANT_LATENCY-2:0], dut.int_take};
      for (int t = 0; t < TAGS; t++) begin
        if (taken[t]) begin
          granted[t]      <= 1'b0;
          retired_once[t] <= 1'b0;
        end else begin
          if (|int_gnt && int_gnt_tag == TAG_W'(t)) begin
            granted[t] <= 1'b1;
          end
          if (retire_valid && retire_tag == TAG_W'(t) && retire_reason != RET_STALE) begin
            retired_once[t] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    window_tag  <= {window_tag[GRANT_LATENCY-2:0], dut.int_tag};
    window_user <= {window_user[GRANT_LATENCY-2:0], dut.u_itags.user};
  end

  // A user asks for a transmit grant only on a tag granted to it. The buffer
  // learns of an internal tag from its context and frees it after its read
  // or its retire, so it never releases a tag inside its window.
  always_comb begin
    if (rst_n && started) begin
      for (int u = 0; u < 2; u++) begin
        assume (!tx_grant_valid[u] || int'(tx_grant_tag[u]) >= TAGS ||
                granted[tx_grant_tag[u][TIDX_W-1:0]]);
      end
      for (int s = 0; s < SEGS; s++) begin
        assume (!release_valid[s] || int'(release_tag[s]) >= TAGS ||
                !in_window[release_tag[s][TIDX_W-1:0]]);
      end
    end
  end

  // The window follows the allocator's grant pipeline. A tag in its window
  // has no retire picked, a cancelled tag stays retired until the buffer
  // releases it, and a granted tag is never marked for a cancel. A read is
  // sent only on a granted tag.
  logic h_window;

  always_comb begin
    h_window = (dut.u_itags.ctx_valid == window_valid[0]) &&
        (!window_valid[0] || dut.u_itags.ctx_tag == window_tag[0]) &&
        (!window_valid[1] || dut.u_itags.gnt_tag == window_tag[1]) &&
        !(&window_valid && (window_tag[0] == window_tag[1] || window_user[0] == window_user[1]));
    for (int u = 0; u < 2; u++) begin
      logic first;
      logic second;
      first  = window_valid[0] && window_user[0] == u[0];
      second = window_valid[1] && window_user[1] == u[0];
      if (dut.u_itags.ctx_due[u] != first || dut.u_itags.gnt_due[u] != second ||
          dut.u_itags.busy[u] != (first || second) ||
          (first && dut.u_itags.busy_tag[u] != window_tag[0]) ||
          (second && dut.u_itags.busy_tag[u] != window_tag[1])) begin
        h_window = 1'b0;
      end
    end
    for (int k = 0; k < GRANT_LATENCY; k++) begin
      if (window_valid[k]) begin
        if (int'(window_tag[k]) < NUM_TAGS || int'(window_tag[k]) >= TAGS) begin
          h_window = 1'b0;
        end else begin
          logic [TIDX_W-1:0] t;
          t = window_tag[k][TIDX_W-1:0];
          if (!out[t] || dut.state[t] != TS_SENT || dut.retired[t] || granted[t] ||
              retired_once[t] || dut.settle[TIDX_W'(t) - TIDX_W'(NUM_TAGS)] != '0 ||
              (k == 0 && dut.pending[t])) begin
            h_window = 1'b0;
          end
        end
      end
    end
    for (int t = NUM_TAGS; t < TAGS; t++) begin
      if (out[t] && retired_once[t] && !granted[t] && (!dut.retired[t] || dut.pending[t])) begin
        h_window = 1'b0;
      end
      if (out[t] && granted[t] && dut.pending[t] && dut.reason[t] == RET_CANCEL) begin
        h_window = 1'b0;
      end
      if (granted_read[t] && !granted[t]) begin
        h_window = 1'b0;
      end
    end
  end

  h_grant_window :
  assert property (@(posedge clk) !(rst_n && started) || h_window);

  // ==========================================================================
  // Contracts of the read path, the controller and the buffer
  // ==========================================================================

  // A burst reserves its tags against the free count before it allocates
  // them, outside the reset quarantine. A request older than the timeout is
  // answered at the queue head and never takes a tag. The issue list hands
  // off or flushes only DMA tags on it. The controller accepts a read only for
  // an outstanding tag or one still in quarantine, and an internal read of
  // an outstanding tag only after its grant was reported. The buffer
  // releases a tag once per allocation, never on both lanes in one cycle,
  // and an internal tag only once its granted read has left.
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
      assume (!sent_valid || (int'(sent_tag) < NUM_TAGS && listed[sent_tag[TIDX_W-1:0]]));
      assume (!flush_valid || (int'(flush_tag) < NUM_TAGS && listed[flush_tag[TIDX_W-1:0]]));
      assume (!(sent_valid && flush_valid && sent_tag == flush_tag));
      for (int s = 0; s < SEGS; s++) begin
        assume (!issue_valid[s] || (int'(issue_tag[s]) < TAGS && (out[issue_tag[s][TIDX_W-1:0]] ||
            (quar[issue_tag[s][TIDX_W-1:0]] && age[issue_tag[s][TIDX_W-1:0]] < AGE_W'(QUAR_TICKS)))));
        assume (!release_valid[s] || (int'(release_tag[s]) < TAGS && out[release_tag[s][TIDX_W-1:0]]));
        assume (!issue_valid[s] || int'(issue_tag[s]) < NUM_TAGS ||
                !out[issue_tag[s][TIDX_W-1:0]] || listed[issue_tag[s][TIDX_W-1:0]]);
        assume (!release_valid[s] || !in_flight[release_tag[s][TIDX_W-1:0]]);
      end
      assume (!(&issue_valid && issue_tag[0] == issue_tag[1]));
      assume (!(&release_valid && release_tag[0] == release_tag[1]));

      // A read dropped at a link down is an internal read granted, reported
      // and not yet sent, and it ends once, in one segment.
      for (int s = 0; s < SEGS; s++) begin
        assume (!issue_drop[s] || (int'(issue_tag[s]) >= NUM_TAGS && int'(issue_tag[s]) < TAGS &&
            in_flight[issue_tag[s][TIDX_W-1:0]] && listed[issue_tag[s][TIDX_W-1:0]]));
        for (int r = 0; r < SEGS; r++) begin
          assume (!(issue_drop[s] && issue_valid[r] && issue_tag[s] == issue_tag[r]));
        end
      end
      assume (!(&issue_drop && issue_tag[0] == issue_tag[1]));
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
      h_out[t] = (out[t] == busy) && (t < NUM_TAGS || dut.state[t] != TS_RSV);
      h_stamp[t] = dut.state[t] == TS_FREE || age[t] >= AGE_W'(QUAR_TICKS) ||
          TICK_CNT_W'(quar_count - dut.issue_stamp[t]) == TICK_CNT_W'(age[t]);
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

  // A grant on its way to the manager names a tag in flight and not yet
  // listed, whose pending retire has not settled. A read in flight and
  // reported is listed.
  logic [TAGS-1:0] in_report;
  logic            h_report;
  logic            h_flight;

  always_comb begin
    in_report = '0;
    h_report  = 1'b1;
    for (int k = 0; k < REPORT_LATENCY; k++) begin
      for (int u = 0; u < 2; u++) begin
        if (report_valid[k][u]) begin
          if (int'(report_tag[k][u]) < NUM_TAGS || int'(report_tag[k][u]) >= TAGS) begin
            h_report = 1'b0;
          end else begin
            in_report[report_tag[k][u][TIDX_W-1:0]] = 1'b1;
            if (!in_flight[report_tag[k][u][TIDX_W-1:0]] || listed[report_tag[k][u][TIDX_W-1:0]]
                || int'(dut.settle[TIDX_W'(report_tag[k][u]) - TIDX_W'(NUM_TAGS)]) > k + 1) begin
              h_report = 1'b0;
            end
          end
        end
      end
    end
    if (&report_valid[0] && report_tag[0][0] == report_tag[0][1]) begin
      h_report = 1'b0;
    end
    h_flight = 1'b1;
    for (int t = NUM_TAGS; t < TAGS; t++) begin
      if (in_flight[t] && (!granted_read[t] || !out[t] || (!in_report[t] && !listed[t]))) begin
        h_flight = 1'b0;
      end
      if (listed[t] && !in_flight[t]) begin
        h_flight = 1'b0;
      end
    end
  end

  h_report_pipe :
  assert property (@(posedge clk) !(rst_n && started) || h_report);
  h_read_in_flight :
  assert property (@(posedge clk) !(rst_n && started) || h_flight);

  // reuse: a tag handed out while outstanding, quarantined, named by a
  // retire still on its way, or past the DMA tags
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
