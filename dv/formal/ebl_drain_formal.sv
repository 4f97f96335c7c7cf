// ============================================================================
// ebl_drain_formal.sv : proof harness of the drain's block frees
// ============================================================================

module ebl_drain_formal
  import ebl_pkg::*;
#(
    parameter int NUM_TAGS    = 4,
    parameter int SLOTS       = 4,
    parameter int RDBUF_BYTES = 2048,
    parameter int BLK_ID_W    = 5
) (
    input logic clk,
    input logic rst_n,

    input logic                 open_valid,
    input logic [   SLOT_W-1:0] open_slot,
    input logic [ DMA_ID_W-1:0] open_id,
    input logic [AXI_LEN_W-1:0] open_len,
    input logic [   FUNC_W-1:0] open_func,

    input logic                                      ctx_valid,
    input logic [$clog2(NUM_TAGS)-1:0]               ctx_tag,
    input logic [          SLOT_W-1:0]               ctx_slot,
    input logic [                 4:0]               ctx_chunk,
    input logic [          FUNC_W-1:0]               ctx_func,
    input logic [                 9:0]               ctx_bytes,
    input logic [                 6:0]               ctx_addr,
    input logic [  CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] ctx_blocks,

    input logic              pick_valid,
    input logic [SLOT_W-1:0] pick_slot,
    input logic [       5:0] pick_chunks,
    input logic              pick_error,

    input logic drain_okay,
    input logic drain_quarantine,

    input logic [RDBUF_BYTES/BLK_BYTES-1:0]            blk_queued,
    input logic [RDBUF_BYTES/BLK_BYTES-1:0]            blk_written,
    input logic [                      1:0][SEG_W-1:0] read_data,

    input logic rready,

    input logic [BLK_ID_W-1:0] watch_pick
);

  localparam int BLK_NUM = RDBUF_BYTES / BLK_BYTES;
  localparam int DMA_IDX_W = $clog2(NUM_TAGS);
  localparam int CTX_IDX_W = $clog2(NUM_TAGS + INT_TAGS);
  localparam int SLOT_IDX_W = $clog2(SLOTS);
  localparam int BANK_W = 3;
  localparam int BLOCKS_W = CHUNK_MAX_BLKS * BLK_ID_W;
  localparam int DCTX_W = FUNC_W + 10 + 7 + BLOCKS_W;
  localparam int BEAT_CNT_W = AXI_LEN_W + 1;
  localparam int SPAN_W = 4;
  localparam int R_DEPTH = 4;

  localparam logic [1:0] T_FREE = 2'd0;
  localparam logic [1:0] T_WRITTEN = 2'd1;
  localparam logic [1:0] T_FETCHED = 2'd2;
  localparam logic [1:0] T_ENDING = 2'd3;

  localparam logic [1:0] S_WAIT = 2'd0;
  localparam logic [1:0] S_QUEUED = 2'd1;
  localparam logic [1:0] S_FETCH = 2'd2;
  localparam logic [1:0] S_FETCHED = 2'd3;

  localparam logic [1:0] F_IDLE = 2'd0;
  localparam logic [1:0] F_INFO = 2'd1;
  localparam logic [1:0] F_FETCH = 2'd2;

  // same layout as the drain's chunk FIFO entry
  typedef struct packed {
    logic                                    slot_error;
    logic [DMA_IDX_W-1:0]                    tag;
    logic                                    okay;
    logic                                    quarantine;
    logic                                    upper;
    logic [3:0]                              blocks_used;
    logic [BEAT_CNT_W-1:0]                   beats;
    logic [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] blocks;
    logic [DMA_ID_W-1:0]                     id;
    logic [SLOT_W-1:0]                       slot;
    logic [FUNC_W-1:0]                       func;
    logic                                    last_chunk;
  } chunk_t;

  localparam int CHUNK_W = $bits(chunk_t);
  localparam int PICK_W = SLOT_W + 6 + 1;

  // ==========================================================================
  // Context word fields
  // ==========================================================================

  function automatic logic [6:0] ctx_adr(input logic [DCTX_W-1:0] c);
    return c[BLOCKS_W+:7];
  endfunction

  function automatic logic [9:0] ctx_len(input logic [DCTX_W-1:0] c);
    return c[BLOCKS_W+7+:10];
  endfunction

  function automatic logic [SPAN_W-1:0] span_of(input logic [6:0] addr, input logic [9:0] bytes);
    logic [10:0] last;
    last = 11'(addr[5:0]) + 11'(bytes) - 11'd1;
    return SPAN_W'(last >> 6) + 1'b1;
  endfunction

  function automatic logic [BEAT_CNT_W-1:0] beats_of(input logic [6:0] addr,
                                                     input logic [9:0] bytes);
    logic [10:0] last;
    last = 11'(addr) + 11'(bytes) - 11'd1;
    return BEAT_CNT_W'(last >> 7) + 1'b1;
  endfunction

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
  // Unit
  // ==========================================================================

  logic                                pick_ready;
  logic [ DMA_IDX_W-1:0]               drain_tag;
  logic [           1:0]               read;
  logic [           1:0][BLK_ID_W-1:0] read_block;
  logic [           1:0]               free;
  logic [           1:0][BLK_ID_W-1:0] free_block;
  logic                                release_now;
  logic [ CTX_IDX_W-1:0]               release_now_tag;
  logic                                release_valid;
  logic [     TAG_W-1:0]               release_tag;
  logic                                release_quarantine;
  logic [    FUNC_W-1:0]               release_func;
  logic                                slot_free_valid;
  logic [    SLOT_W-1:0]               slot_free;
  logic [    FUNC_W-1:0]               slot_free_func;
  logic                                rvalid;
  logic [  DMA_ID_W-1:0]               rid;
  logic [DMA_DATA_W-1:0]               rdata;
  logic [           1:0]               rresp;
  logic                                rlast;
  logic [    SLOT_W-1:0]               r_slot;
  logic                                r_fifo_push;
  logic                                r_fifo_full;

  ebl_cpl_buf_drain #(
      .NUM_TAGS   (NUM_TAGS),
      .RDBUF_BYTES(RDBUF_BYTES),
      .BLK_ID_W   (BLK_ID_W),
      .CTX_IDX_W  (CTX_IDX_W),
      .DMA_IDX_W  (DMA_IDX_W),
      .R_DEPTH    (R_DEPTH),
      .SLOTS      (SLOTS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .open_valid        (open_valid),
      .open_slot         (open_slot),
      .open_id           (open_id),
      .open_len          (open_len),
      .open_func         (open_func),
      .ctx_valid         (ctx_valid),
      .ctx_tag           (ctx_tag),
      .ctx_slot          (ctx_slot),
      .ctx_chunk         (ctx_chunk),
      .ctx_func          (ctx_func),
      .ctx_bytes         (ctx_bytes),
      .ctx_addr          (ctx_addr),
      .ctx_blocks        (ctx_blocks),
      .pick_valid        (pick_valid),
      .pick_slot         (pick_slot),
      .pick_chunks       (pick_chunks),
      .pick_error        (pick_error),
      .pick_ready        (pick_ready),
      .drain_tag         (drain_tag),
      .drain_okay        (drain_okay),
      .drain_quarantine  (drain_quarantine),
      .blk_queued        (blk_queued),
      .blk_written       (blk_written),
      .read              (read),
      .read_block        (read_block),
      .read_data         (read_data),
      .free              (free),
      .free_block        (free_block),
      .release_now       (release_now),
      .release_now_tag   (release_now_tag),
      .release_valid     (release_valid),
      .release_tag       (release_tag),
      .release_quarantine(release_quarantine),
      .release_func      (release_func),
      .slot_free_valid   (slot_free_valid),
      .slot_free         (slot_free),
      .slot_free_func    (slot_free_func),
      .rvalid            (rvalid),
      .rready            (rready),
      .rid               (rid),
      .rdata             (rdata),
      .rresp             (rresp),
      .rlast             (rlast),
      .r_slot            (r_slot),
      .r_fifo_push       (r_fifo_push),
      .r_fifo_full       (r_fifo_full)
  );

  // ==========================================================================
  // Shadow of tags, slots and blocks
  // ==========================================================================

  logic   [  NUM_TAGS-1:0][           1:0] t_phase;
  logic   [  NUM_TAGS-1:0][    DCTX_W-1:0] t_ctx;
  logic   [  NUM_TAGS-1:0][SLOT_IDX_W-1:0] t_slot;
  logic   [  NUM_TAGS-1:0][           5:0] t_chunk;
  logic   [     SLOTS-1:0]                 s_open;
  logic   [     SLOTS-1:0]                 s_armed;
  logic   [     SLOTS-1:0]                 s_drained;
  logic   [     SLOTS-1:0][           1:0] s_stage;
  logic   [     SLOTS-1:0][           5:0] s_ctx;
  logic                                    prev_valid;
  logic   [SLOT_IDX_W-1:0]                 prev_slot;
  logic   [ DMA_IDX_W-1:0]                 prev_tag;
  logic                                    prev_pick_ready;
  logic                                    last_go;
  logic   [  BLK_ID_W-1:0]                 watch;
  logic                                    watch_owed;
  logic   [ DMA_IDX_W-1:0]                 watch_owner;
  logic                                    watch_freed;
  logic                                    watch_taken;

  logic   [    SPAN_W-1:0]                 new_span;
  logic                                    fetch_push;
  logic                                    fetch_end;
  logic                                    slot_drained;
  chunk_t                                  head;
  logic                                    head_tagged;
  logic   [ DMA_IDX_W-1:0]                 free_tag;

  assign new_span = span_of(ctx_addr, ctx_bytes);
  assign fetch_push = dut.f_state == F_FETCH && dut.cf_push;
  assign fetch_end = dut.cf_push && (dut.f_state != F_FETCH || dut.f_left == 6'd1);
  assign head = dut.cf_head;
  assign head_tagged = !dut.cf_empty && !head.slot_error;
  assign slot_drained = dut.go && dut.last_beat && head.last_chunk;
  assign free_tag = DMA_IDX_W'(release_tag);

  // One block, chosen freely at the start, stands for every block.
  always_ff @(posedge clk) begin
    if (!started) begin
      watch <= watch_pick;
    end
  end

  always_comb begin
    watch_freed = (free[0] && free_block[0] == watch) || (free[1] && free_block[1] == watch);
    watch_taken = 1'b0;
    for (int p = 0; p < CHUNK_MAX_BLKS; p++) begin
      if (ctx_valid && SPAN_W'(p) < new_span && ctx_blocks[p] == watch) begin
        watch_taken = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t_phase         <= '0;
      s_open          <= '0;
      s_armed         <= '0;
      s_drained       <= '0;
      s_stage         <= '0;
      s_ctx           <= '0;
      prev_valid      <= 1'b0;
      prev_pick_ready <= 1'b0;
      last_go         <= 1'b0;
      watch_owed      <= 1'b0;
    end else begin
      prev_pick_ready <= pick_ready;
      last_go         <= dut.go && head_tagged;

      // tags
      if (fetch_push) begin
        t_phase[dut.f_tag] <= T_FETCHED;
      end
      if (release_now) begin
        t_phase[DMA_IDX_W'(release_now_tag)] <= T_ENDING;
      end
      if (release_valid) begin
        t_phase[free_tag] <= T_FREE;
      end
      if (ctx_valid) begin
        t_phase[ctx_tag] <= T_WRITTEN;
        t_ctx[ctx_tag]   <= {ctx_func, ctx_bytes, ctx_addr, ctx_blocks};
        t_slot[ctx_tag]  <= SLOT_IDX_W'(ctx_slot);
        t_chunk[ctx_tag] <= 6'(ctx_chunk);
        prev_valid       <= 1'b1;
        prev_slot        <= SLOT_IDX_W'(ctx_slot);
        prev_tag         <= ctx_tag;
      end

      // slots
      if (ctx_valid) begin
        s_ctx[SLOT_IDX_W'(ctx_slot)] <= s_ctx[SLOT_IDX_W'(ctx_slot)] + 1'b1;
      end
      if (pick_valid) begin
        s_armed[SLOT_IDX_W'(pick_slot)] <= 1'b1;
        s_stage[SLOT_IDX_W'(pick_slot)] <= S_QUEUED;
      end
      if (dut.take_slot) begin
        s_stage[SLOT_IDX_W'(dut.slot_raddr)] <= S_FETCH;
      end
      if (fetch_end) begin
        s_stage[SLOT_IDX_W'(dut.f_slot)] <= S_FETCHED;
      end
      if (slot_drained) begin
        s_drained[SLOT_IDX_W'(head.slot)] <= 1'b1;
      end
      if (slot_free_valid) begin
        s_open[SLOT_IDX_W'(slot_free)] <= 1'b0;
      end
      if (open_valid) begin
        s_open[SLOT_IDX_W'(open_slot)]    <= 1'b1;
        s_armed[SLOT_IDX_W'(open_slot)]   <= 1'b0;
        s_drained[SLOT_IDX_W'(open_slot)] <= 1'b0;
        s_stage[SLOT_IDX_W'(open_slot)]   <= S_WAIT;
        s_ctx[SLOT_IDX_W'(open_slot)]     <= '0;
      end

      // the watched block
      if (watch_freed) begin
        watch_owed <= 1'b0;
      end
      if (watch_taken) begin
        watch_owed  <= 1'b1;
        watch_owner <= ctx_tag;
      end
    end
  end

  // ==========================================================================
  // Contracts of the read contexts and of the pick
  // ==========================================================================

  // Slots are opened again only after their slot_free. The context writes of
  // a slot come in chunk order, each for a tag given back, and are not
  // interleaved with those of another slot. A chunk spans one to eight
  // blocks in consecutive banks, none of them out. A slot is picked once per
  // opening, after its last context write, with its chunk count, and with
  // the error flag only when it has no tag. A pick follows a cycle of
  // pick_ready.
  logic ctx_ok;
  logic pick_ok;

  always_comb begin
    logic [10:0] end_byte;

    end_byte = 11'(ctx_addr[5:0]) + 11'(ctx_bytes);
    ctx_ok = 32'(ctx_slot) < SLOTS && t_phase[ctx_tag] == T_FREE &&
        s_open[SLOT_IDX_W'(ctx_slot)] && !s_armed[SLOT_IDX_W'(ctx_slot)] &&
        !(pick_valid && pick_slot == ctx_slot) && 6'(ctx_chunk) == s_ctx[SLOT_IDX_W'(ctx_slot)] &&
        (ctx_chunk == '0 || (prev_valid && prev_slot == SLOT_IDX_W'(ctx_slot))) &&
        ctx_bytes != '0 && end_byte <= 11'(CHUNK_MAX_BLKS * BLK_BYTES) &&
        !(watch_taken && watch_owed);
    for (int p = 0; p < CHUNK_MAX_BLKS; p++) begin
      if (p + 1 < CHUNK_MAX_BLKS && SPAN_W'(p + 1) < new_span &&
          ctx_blocks[(p+1)%CHUNK_MAX_BLKS][BANK_W-1:0] != ctx_blocks[p][BANK_W-1:0] + 1'b1) begin
        ctx_ok = 1'b0;
      end
    end

    pick_ok = prev_pick_ready && 32'(pick_slot) < SLOTS && s_open[SLOT_IDX_W'(pick_slot)] &&
        !s_armed[SLOT_IDX_W'(pick_slot)] && pick_chunks == s_ctx[SLOT_IDX_W'(pick_slot)] &&
        (!pick_error || pick_chunks == '0);
  end

  always_comb begin
    if (rst_n && started) begin
      assume (!open_valid || (32'(open_slot) < SLOTS && !s_open[SLOT_IDX_W'(open_slot)]));
      assume (!ctx_valid || ctx_ok);
      assume (!pick_valid || pick_ok);
    end
  end

  // ==========================================================================
  `include "ebl_drain_invariants.svh"

  // Properties
  // ==========================================================================

  // a block is freed only while a chunk holds it, and on one lane
  block_freed_once :
  assert property (@(posedge clk) !(rst_n && started) || !watch_freed || watch_owed);

  free_blocks_apart :
  assert property (@(posedge clk) !(rst_n && started) ||
      !(&free && free_block[0] == watch && free_block[1] == watch));

  // a tag goes back only once every block of its chunk is free
  blocks_back_at_release :
  assert property (@(posedge clk) !(rst_n && started) || !release_valid ||
      (32'(release_tag) < NUM_TAGS && !(watch_owed && !watch_freed && watch_owner == free_tag)));

  // ==========================================================================
  // Cover
  // ==========================================================================

  // reached: a tag given back after a completed chunk of two beats, one
  // after a retired chunk, a slot answered SLVERR, a slot of two chunks
  // drained, and a block handed out again
  logic [NUM_TAGS-1:0] was_okay;
  logic [NUM_TAGS-1:0] was_failed;
  logic [NUM_TAGS-1:0] was_long;
  logic [ BLK_NUM-1:0] was_freed;
  logic                error_slot;
  logic                long_slot;
  logic                reused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_okay   <= '0;
      was_failed <= '0;
      was_long   <= '0;
      was_freed  <= '0;
      error_slot <= 1'b0;
      long_slot  <= 1'b0;
      reused     <= 1'b0;
    end else begin
      if (dut.go && head_tagged) begin
        was_okay[head.tag]   <= head.okay;
        was_failed[head.tag] <= !head.okay;
        was_long[head.tag]   <= dut.beat != '0;
      end
      for (int k = 0; k < 2; k++) begin
        if (free[k]) begin
          was_freed[free_block[k]] <= 1'b1;
        end
      end
      if (dut.go && !dut.cf_empty && head.slot_error) begin
        error_slot <= 1'b1;
      end
      if (slot_drained && !head.slot_error && s_ctx[SLOT_IDX_W'(head.slot)] >= 6'd2) begin
        long_slot <= 1'b1;
      end
      if (ctx_valid && was_freed[ctx_blocks[0]]) begin
        reused <= 1'b1;
      end
    end
  end

  completed_released :
  cover property (@(posedge clk) rst_n && started && release_valid && was_okay[free_tag] &&
      was_long[free_tag]);
  retired_released :
  cover property (@(posedge clk) rst_n && started && release_valid && was_failed[free_tag]);
  error_slot_drained :
  cover property (@(posedge clk) rst_n && started && error_slot && slot_free_valid);
  two_chunks_drained :
  cover property (@(posedge clk) rst_n && started && long_slot && slot_free_valid);
  block_reused :
  cover property (@(posedge clk) rst_n && started && reused);

endmodule
