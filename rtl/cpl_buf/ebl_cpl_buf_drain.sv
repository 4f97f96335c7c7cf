// ============================================================================
// ebl_cpl_buf_drain.sv : drain of finished reads onto the R channel
// ============================================================================

module ebl_cpl_buf_drain
  import ebl_pkg::*;
#(
    parameter int NUM_TAGS    = 512,
    parameter int RDBUF_BYTES = 131072,
    parameter int BLK_ID_W    = 11,
    parameter int BLK_NUM     = RDBUF_BYTES / BLK_BYTES,
    parameter int CTX_IDX_W   = $clog2(NUM_TAGS + INT_TAGS),
    parameter int DMA_IDX_W   = $clog2(NUM_TAGS),
    parameter int R_DEPTH     = 4,
    parameter int SLOTS       = RD_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // slots opened at AR acceptance
    input logic                 open_valid,
    input logic [   SLOT_W-1:0] open_slot,
    input logic [ DMA_ID_W-1:0] open_id,
    input logic [AXI_LEN_W-1:0] open_len,
    input logic [   FUNC_W-1:0] open_func,

    // Static context of DMA tags
    input logic                                         ctx_valid,
    input logic [          DMA_IDX_W-1:0]               ctx_tag,
    input logic [             SLOT_W-1:0]               ctx_slot,
    input logic [BURST_CHUNK_INDEX_W-1:0]               ctx_chunk,
    input logic [             FUNC_W-1:0]               ctx_func,
    input logic [      CHUNK_BYTES_W-1:0]               ctx_bytes,
    input logic [               LA_W-1:0]               ctx_addr,
    input logic [     CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] ctx_blocks,

    // Finished slots
    input  logic                      pick_valid,
    input  logic [        SLOT_W-1:0] pick_slot,
    input  logic [BURST_CHUNKS_W-1:0] pick_chunks,
    input  logic                      pick_error,
    output logic                      pick_ready,

    // look-up of a finished tag
    output logic [DMA_IDX_W-1:0] drain_tag,
    input  logic                 drain_okay,
    input  logic                 drain_quarantine,

    // data SRAM
    input  logic [BLK_NUM-1:0]               blk_queued,
    input  logic [BLK_NUM-1:0]               blk_written,
    output logic [        1:0]               read,
    output logic [        1:0][BLK_ID_W-1:0] read_block,
    input  logic [        1:0][   SEG_W-1:0] read_data,
    output logic [        1:0]               free,
    output logic [        1:0][BLK_ID_W-1:0] free_block,

    // tags and slots given back
    output logic                 release_now,
    output logic [CTX_IDX_W-1:0] release_now_tag,
    output logic                 release_valid,
    output logic [    TAG_W-1:0] release_tag,
    output logic                 release_quarantine,
    output logic [   FUNC_W-1:0] release_func,
    output logic                 slot_free_valid,
    output logic [   SLOT_W-1:0] slot_free,
    output logic [   FUNC_W-1:0] slot_free_func,

    // R channel
    output logic                  rvalid,
    input  logic                  rready,
    output logic [  DMA_ID_W-1:0] rid,
    output logic [DMA_DATA_W-1:0] rdata,
    output logic [AXI_RESP_W-1:0] rresp,
    output logic                  rlast,

    // observation for the checker
    output logic [SLOT_W-1:0] r_slot,
    output logic              r_fifo_push,
    output logic              r_fifo_full
);

  localparam int BLOCKS_W           = CHUNK_MAX_BLKS * BLK_ID_W;
  localparam int SLOT_INFO_W        = DMA_ID_W + AXI_LEN_W + FUNC_W;
  localparam int CHUNK_CTX_W        = FUNC_W + CHUNK_BYTES_W + LA_W + BLOCKS_W;
  localparam int PICK_W             = SLOT_W + BURST_CHUNKS_W + 1;
  localparam int BEAT_CNT_W         = AXI_LEN_W + 1;
  localparam int R_COUNT_W          = $clog2(R_DEPTH + 1);
  localparam int SLOT_FIFO_DEPTH    = 4;
  localparam int CHUNK_FIFO_DEPTH   = 4;
  localparam int SLOT_FIFO_COUNT_W  = $clog2(SLOT_FIFO_DEPTH + 1);
  localparam int CHUNK_FIFO_COUNT_W = $clog2(CHUNK_FIFO_DEPTH + 1);
  localparam int R_ENTRY_W          = DMA_DATA_W + DMA_ID_W + 2 + 1 + SLOT_W + FUNC_W;

  typedef struct packed {
    logic                                    slot_error;
    logic [DMA_IDX_W-1:0]                    tag;
    logic                                    okay;
    logic                                    quarantine;
    logic                                    upper;
    logic [CHUNK_BLK_W-1:0]                  blocks_used;
    logic [BEAT_CNT_W-1:0]                   beats;
    logic [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] blocks;
    logic [DMA_ID_W-1:0]                     id;
    logic [SLOT_W-1:0]                       slot;
    logic [FUNC_W-1:0]                       func;
    logic                                    last_chunk;
  } chunk_t;

  localparam int CHUNK_W = $bits(chunk_t);

  // ==========================================================================
  // Slot and chunk link RAMs
  // ==========================================================================

  logic                   slot_re;
  logic [SLOT_INFO_W-1:0] slot_info;
  logic                   first_re;
  logic [  DMA_IDX_W-1:0] first_tag;
  logic                   chunk_re;
  logic [  DMA_IDX_W-1:0] chunk_raddr;
  logic [CHUNK_CTX_W-1:0] chunk_ctx;
  logic [  DMA_IDX_W-1:0] next_tag;
  logic [  DMA_IDX_W-1:0] last_ctx_tag;
  logic [     SLOT_W-1:0] slot_raddr;

  always_ff @(posedge clk) begin
    if (ctx_valid) begin
      last_ctx_tag <= ctx_tag;
    end
  end

  ebl_ram_1r1w #(
      .WIDTH (SLOT_INFO_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_slot_info (
      .clk  (clk),
      .we   (open_valid),
      .waddr(open_slot),
      .wdata({open_id, open_len, open_func}),
      .re   (slot_re),
      .raddr(slot_raddr),
      .rdata(slot_info)
  );

  ebl_ram_1r1w #(
      .WIDTH (DMA_IDX_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_first_tag (
      .clk  (clk),
      .we   (ctx_valid && ctx_chunk == '0),
      .waddr(ctx_slot),
      .wdata(ctx_tag),
      .re   (first_re),
      .raddr(slot_raddr),
      .rdata(first_tag)
  );

  ebl_ram_1r1w #(
      .WIDTH(DMA_IDX_W),
      .DEPTH(NUM_TAGS)
  ) u_next_tag (
      .clk  (clk),
      .we   (ctx_valid && ctx_chunk != '0),
      .waddr(last_ctx_tag),
      .wdata(ctx_tag),
      .re   (chunk_re),
      .raddr(chunk_raddr),
      .rdata(next_tag)
  );

  ebl_ram_1r1w #(
      .WIDTH(CHUNK_CTX_W),
      .DEPTH(NUM_TAGS)
  ) u_drain_ctx (
      .clk  (clk),
      .we   (ctx_valid),
      .waddr(ctx_tag),
      .wdata({ctx_func, ctx_bytes, ctx_addr, ctx_blocks}),
      .re   (chunk_re),
      .raddr(chunk_raddr),
      .rdata(chunk_ctx)
  );

  // ==========================================================================
  // Picked slots
  // ==========================================================================

  logic                         sf_pop;
  logic                         sf_empty;
  logic [           PICK_W-1:0] sf_head;
  logic [SLOT_FIFO_COUNT_W-1:0] sf_count;
  // The slot FIFO is kept from filling by pick_ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         sf_full;
  /* verilator lint_on UNUSEDSIGNAL */

  ebl_sync_fifo #(
      .WIDTH(PICK_W),
      .DEPTH(SLOT_FIFO_DEPTH)
  ) u_slot_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (pick_valid),
      .push_data({pick_slot, pick_chunks, pick_error}),
      .full     (sf_full),
      .pop      (sf_pop),
      .pop_data (sf_head),
      .empty    (sf_empty),
      .count    (sf_count)
  );

  // Room for the registered pick
  assign pick_ready = (sf_count <= SLOT_FIFO_COUNT_W'(SLOT_FIFO_DEPTH - 2));

  // ==========================================================================
  // Chunk fetch, one tag a cycle down the slot's list
  // ==========================================================================

  typedef enum logic [1:0] {
    F_IDLE  = 2'd0,
    F_INFO  = 2'd1,
    F_FETCH = 2'd2
  } fetch_state_e;

  fetch_state_e                          f_state;
  fetch_state_e                          f_state_next;
  logic         [            SLOT_W-1:0] f_slot;
  logic         [    BURST_CHUNKS_W-1:0] f_chunks;
  logic                                  f_error;
  logic         [    BURST_CHUNKS_W-1:0] f_left;
  logic         [         DMA_IDX_W-1:0] f_tag;
  logic         [          DMA_ID_W-1:0] f_id;

  logic                                  take_slot;
  logic                                  cf_push;
  chunk_t                                cf_push_data;
  logic                                  cf_full;
  logic                                  cf_pop;
  chunk_t                                cf_head;
  logic                                  cf_empty;
  // The fetcher looks at full only, and the R credits at r_used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [CHUNK_FIFO_COUNT_W-1:0] cf_count;
  logic         [         R_COUNT_W-1:0] r_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [          DMA_ID_W-1:0] info_id;
  logic         [         AXI_LEN_W-1:0] info_len;
  logic         [            FUNC_W-1:0] info_func;
  logic         [            FUNC_W-1:0] tag_func;
  logic         [     CHUNK_BYTES_W-1:0] tag_bytes;
  logic         [              LA_W-1:0] tag_addr;
  logic         [          BLOCKS_W-1:0] tag_blocks;

  assign {info_id, info_len, info_func} = slot_info;
  assign {tag_func, tag_bytes, tag_addr, tag_blocks} = chunk_ctx;
  assign slot_raddr = sf_head[PICK_W-1-:SLOT_W];
  assign drain_tag = f_tag;

  always_comb begin
    logic [CHUNK_BYTES_W-1:0] last_blk_pos;
    logic [CHUNK_BYTES_W-1:0] last_beat_pos;

    f_state_next  = f_state;
    take_slot     = 1'b0;
    cf_push       = 1'b0;
    chunk_re      = 1'b0;
    chunk_raddr   = next_tag;
    cf_push_data  = '0;

    last_blk_pos  = CHUNK_BYTES_W'(tag_addr[BLK_SHIFT-1:0]) + tag_bytes - CHUNK_BYTES_W'(1);
    last_beat_pos = CHUNK_BYTES_W'(tag_addr) + tag_bytes - CHUNK_BYTES_W'(1);

    unique case (f_state)
      F_IDLE: begin
        take_slot = !sf_empty;
      end
      F_INFO: begin
        if (f_error || f_chunks == '0) begin
          cf_push                 = !cf_full;
          cf_push_data.slot_error = 1'b1;
          cf_push_data.beats      = BEAT_CNT_W'(info_len) + 1'b1;
          cf_push_data.id         = info_id;
          cf_push_data.slot       = f_slot;
          cf_push_data.func       = info_func;
          cf_push_data.last_chunk = 1'b1;
          take_slot               = cf_push && !sf_empty;
        end else begin
          chunk_re     = 1'b1;
          chunk_raddr  = first_tag;
          f_state_next = F_FETCH;
        end
      end
      F_FETCH: begin
        cf_push                  = !cf_full;
        cf_push_data.tag         = f_tag;
        cf_push_data.okay        = drain_okay;
        cf_push_data.quarantine  = drain_quarantine;
        cf_push_data.upper       = tag_addr[BLK_SHIFT];
        cf_push_data.blocks_used = CHUNK_BLK_W'(last_blk_pos >> BLK_SHIFT) + CHUNK_BLK_W'(1);
        cf_push_data.beats       = BEAT_CNT_W'(last_beat_pos >> 7) + 1'b1;
        cf_push_data.blocks      = tag_blocks;
        cf_push_data.id          = f_id;
        cf_push_data.slot        = f_slot;
        cf_push_data.func        = tag_func;
        cf_push_data.last_chunk  = (f_left == BURST_CHUNKS_W'(1));
        if (cf_push && f_left != BURST_CHUNKS_W'(1)) begin
          chunk_re = 1'b1;
        end
        take_slot = cf_push && (f_left == BURST_CHUNKS_W'(1)) && !sf_empty;
      end
      default: begin
      end
    endcase

    if (cf_push && (f_state != F_FETCH || f_left == BURST_CHUNKS_W'(1))) begin
      f_state_next = F_IDLE;
    end
    if (take_slot) begin
      f_state_next = F_INFO;
    end
  end

  assign sf_pop   = take_slot;
  assign slot_re  = take_slot;
  assign first_re = take_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f_state <= F_IDLE;
    end else begin
      f_state <= f_state_next;
    end
  end

  always_ff @(posedge clk) begin
    if (take_slot) begin
      {f_slot, f_chunks, f_error} <= sf_head;
    end
    if (f_state == F_INFO) begin
      f_id   <= info_id;
      f_tag  <= first_tag;
      f_left <= f_chunks;
    end else if (f_state == F_FETCH && cf_push) begin
      f_tag  <= next_tag;
      f_left <= f_left - BURST_CHUNKS_W'(1);
    end
  end

  ebl_sync_fifo #(
      .WIDTH(CHUNK_W),
      .DEPTH(CHUNK_FIFO_DEPTH)
  ) u_chunk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (cf_push),
      .push_data(cf_push_data),
      .full     (cf_full),
      .pop      (cf_pop),
      .pop_data (cf_head),
      .empty    (cf_empty),
      .count    (cf_count)
  );

  // ==========================================================================
  // Beat issue, two blocks a cycle
  // ==========================================================================

  logic [BEAT_CNT_W-1:0]               beat;
  logic [ R_COUNT_W-1:0]               r_used;
  logic                                r_pop;
  logic                                go;
  logic                                last_beat;
  logic [           1:0]               present;
  logic [           1:0]               settled;
  logic [           1:0][BLK_ID_W-1:0] beat_block;

  always_comb begin
    logic [BEAT_CNT_W:0] pos_low;
    logic [BEAT_CNT_W:0] pos_high;

    // An upper-half start leaves the first beat without its low block.
    pos_high = {beat, 1'b0} + (BEAT_CNT_W + 1)'(!cf_head.upper);
    pos_low = pos_high - 1'b1;
    present[0] = !(cf_head.upper && beat == '0) && (pos_low < (BEAT_CNT_W + 1)'(cf_head.blocks_used));
    present[1] = (pos_high < (BEAT_CNT_W + 1)'(cf_head.blocks_used));
    beat_block[0] = cf_head.blocks[pos_low[CHUNK_BLK_INDEX_W-1:0]];
    beat_block[1] = cf_head.blocks[pos_high[CHUNK_BLK_INDEX_W-1:0]];

    // A good chunk waits for its data and a failed one for its queued writes.
    for (int k = 0; k < 2; k++) begin
      settled[k] = !present[k] ||
          (cf_head.okay ? blk_written[beat_block[k]] : !blk_queued[beat_block[k]]);
    end

    last_beat = (beat == cf_head.beats - 1'b1);
    go        = !cf_empty && (r_used < R_COUNT_W'(R_DEPTH)) && (&settled);
  end

  assign cf_pop          = go && last_beat;
  assign release_now     = go && last_beat && !cf_head.slot_error;
  assign release_now_tag = CTX_IDX_W'(cf_head.tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat   <= '0;
      r_used <= '0;
    end else begin
      if (go) begin
        beat <= last_beat ? '0 : beat + 1'b1;
      end
      r_used <= r_used + R_COUNT_W'(go) - R_COUNT_W'(r_pop);
    end
  end

  // ==========================================================================
  // Read, free and release
  // ==========================================================================

  logic                p1_valid;
  logic                p1_okay;
  logic                p1_last;
  logic [DMA_ID_W-1:0] p1_id;
  logic [  SLOT_W-1:0] p1_slot;
  logic [  FUNC_W-1:0] p1_func;
  logic [         1:0] p1_keep;
  logic                p2_valid;
  logic                p2_okay;
  logic                p2_last;
  logic [DMA_ID_W-1:0] p2_id;
  logic [  SLOT_W-1:0] p2_slot;
  logic [  FUNC_W-1:0] p2_func;
  logic [         1:0] p2_keep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read          <= '0;
      free          <= '0;
      release_valid <= 1'b0;
      p1_valid      <= 1'b0;
      p2_valid      <= 1'b0;
    end else begin
      read          <= {2{go && cf_head.okay}} & present;
      free          <= {2{go}} & present;
      release_valid <= release_now;
      p1_valid      <= go;
      p2_valid      <= p1_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_block         <= beat_block;
    free_block         <= beat_block;
    release_tag        <= TAG_W'(cf_head.tag);
    release_quarantine <= cf_head.quarantine;
    release_func       <= cf_head.func;
    if (go) begin
      p1_okay <= cf_head.okay;
      p1_last <= cf_head.last_chunk && last_beat;
      p1_id   <= cf_head.id;
      p1_slot <= cf_head.slot;
      p1_func <= cf_head.func;
      p1_keep <= {2{cf_head.okay}} & present;
    end
    if (p1_valid) begin
      p2_okay <= p1_okay;
      p2_last <= p1_last;
      p2_id   <= p1_id;
      p2_slot <= p1_slot;
      p2_func <= p1_func;
      p2_keep <= p1_keep;
    end
  end

  // ==========================================================================
  // R channel
  // ==========================================================================

  logic [ R_ENTRY_W-1:0] r_push_data;
  logic [ R_ENTRY_W-1:0] r_head;
  logic                  r_empty;
  logic [DMA_DATA_W-1:0] beat_data;
  logic [    FUNC_W-1:0] r_func;

  // Blocks outside the chunk and failed beats go out as zeros.
  assign beat_data = {
    p2_keep[1] ? read_data[1] : {SEG_W{1'b0}}, p2_keep[0] ? read_data[0] : {SEG_W{1'b0}}
  };
  assign r_push_data = {
    beat_data, p2_id, (p2_okay ? AXI_OKAY : AXI_SLVERR), p2_last, p2_slot, p2_func
  };

  ebl_sync_fifo #(
      .WIDTH(R_ENTRY_W),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (p2_valid),
      .push_data(r_push_data),
      .full     (r_fifo_full),
      .pop      (r_pop),
      .pop_data (r_head),
      .empty    (r_empty),
      .count    (r_count)
  );

  assign rvalid = rst_n && !r_empty;
  assign {rdata, rid, rresp, rlast, r_slot, r_func} = r_head;
  assign r_pop = rvalid && rready;
  assign r_fifo_push = p2_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_free_valid <= 1'b0;
    end else begin
      slot_free_valid <= r_pop && rlast;
    end
  end

  always_ff @(posedge clk) begin
    if (r_pop) begin
      slot_free      <= r_slot;
      slot_free_func <= r_func;
    end
  end

endmodule
