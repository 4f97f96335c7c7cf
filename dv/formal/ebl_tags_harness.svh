// ============================================================================
// ebl_tags_harness.svh : tag pool, its contracts and its ports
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
    input logic [SEGS-1:0][TAG_W-1:0] issue_tag,

    input logic [SEGS-1:0]            release_valid,
    input logic [SEGS-1:0][TAG_W-1:0] release_tag,
    input logic [SEGS-1:0]            release_quar,

    input logic [1:0]             int_req_valid,
    input logic [1:0]             int_req_prefetch,
    input logic [1:0][FUNC_W-1:0] int_req_func,
    input logic [1:0][       6:0] int_req_addr,
    input logic [1:0]             int_drop_valid,
    input logic [1:0][ TAG_W-1:0] int_drop_tag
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
  // Tick and reset quarantine
  // ==========================================================================

  logic [TICK_CNT_W-1:0] tick_count;
  logic [     AGE_W-1:0] reset_age;
  logic                  reset_quar;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= '0;
      reset_age  <= '0;
    end else begin
      tick_count <= tick_count + TICK_CNT_W'(tick_step);
      if (tick_step && reset_age < AGE_W'(QUAR_TICKS)) begin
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
      .reset_quar      (reset_quar),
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
