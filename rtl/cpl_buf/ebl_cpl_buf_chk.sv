// ============================================================================
// ebl_cpl_buf_chk.sv : assertions of the completion reassembly buffer
// ============================================================================

module ebl_cpl_buf_chk
  import ebl_pkg::*;
#(
    parameter int NUM_TAGS    = 512,
    parameter int CTX_DEPTH   = NUM_TAGS + INT_TAGS,
    parameter int RDBUF_BYTES = 131072,
    parameter int BLK_ID_W    = 11,
    parameter int BLK_NUM     = RDBUF_BYTES / BLK_BYTES,
    parameter int BANKS       = 8,
    parameter int QUEUES      = BANKS * SEGS
) (
    input logic clk,
    input logic rst_n,

    // completion lanes
    input logic                                      lane_ready,
    input logic                                      bank_room,
    input logic                                      bank_running,
    input logic         [SEGS-1:0]                   lane_valid,
    input logic         [SEGS-1:0]                   lane_first,
    input logic         [SEGS-1:0]                   lane_last,
    input logic         [SEGS-1:0][LANE_PIECE_W-1:0] lane_piece,
    input ebl_cpl_hdr_t [SEGS-1:0]                   lane_hdr,
    input logic         [SEGS-1:0][       SEG_W-1:0] lane_data,

    // read contexts
    input logic                                         open_valid,
    input logic [             SLOT_W-1:0]               open_slot,
    input logic [          AXI_LEN_W-1:0]               open_len,
    input logic                                         ctx_valid,
    input logic [              TAG_W-1:0]               ctx_tag,
    input logic                                         ctx_internal,
    input logic [             SLOT_W-1:0]               ctx_slot,
    input logic [BURST_CHUNK_INDEX_W-1:0]               ctx_chunk,
    input logic [      CHUNK_BYTES_W-1:0]               ctx_bytes,
    // The half-beat bit of the address does not move a block.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [               LA_W-1:0]               ctx_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [     CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] ctx_blocks,
    input logic [               SEGS-1:0]               release_valid,
    input logic [               SEGS-1:0][   TAG_W-1:0] release_tag,
    input logic                                         slot_free_valid,
    input logic [             SLOT_W-1:0]               slot_free,

    // slots handed to the drain
    input logic                      pick_valid,
    input logic [        SLOT_W-1:0] pick_slot,
    input logic [BURST_CHUNKS_W-1:0] pick_chunks,
    input logic                      pick_error,
    input logic                      pick_ready,

    // R channel
    input logic                  rvalid,
    input logic                  rready,
    input logic [  DMA_ID_W-1:0] rid,
    input logic [DMA_DATA_W-1:0] rdata,
    input logic [AXI_RESP_W-1:0] rresp,
    input logic                  rlast,
    input logic [    SLOT_W-1:0] r_slot,
    input logic                  r_fifo_push,
    input logic                  r_fifo_full,

    // data SRAM
    input logic [   SEGS-1:0][         1:0]               d_write,
    input logic [   SEGS-1:0][         1:0][BLK_ID_W-1:0] d_write_block,
    input logic [ QUEUES-1:0]                             wq_push,
    input logic [ QUEUES-1:0]                             wq_full,
    input logic [  BANKS-1:0]                             bank_write,
    input logic [  BANKS-1:0][BLK_ID_W-1:0]               bank_write_block,
    input logic [        1:0]                             bank_read,
    input logic [        1:0][BLK_ID_W-1:0]               bank_read_block,
    input logic [        1:0]                             blk_free,
    input logic [        1:0][BLK_ID_W-1:0]               blk_free_block,
    input logic [BLK_NUM-1:0]                             blk_queued,
    input logic [BLK_NUM-1:0]                             blk_written
);

  localparam int CTX_IDX_W = $clog2(CTX_DEPTH);
  localparam int BANK_W    = $clog2(BANKS);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  lane_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|lane_valid && !lane_ready) |=>
      (lane_valid == $past(
      lane_valid
  )) && $stable(
      lane_hdr
  ) && $stable(
      lane_data
  ))
  else $error("completion lanes changed while held");

  // Only a nearly full bank write queue or RAM start-up holds the link.
  lane_ready_cause :
  assert property (@(posedge clk) disable iff (!rst_n) lane_ready == (bank_room && bank_running))
  else $error("completion lanes held for a reason other than the bank write queues");

  r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (rvalid && !rready) |=> rvalid && $stable(
      rid
  ) && $stable(
      rdata
  ) && $stable(
      rresp
  ) && $stable(
      rlast
  ))
  else $error("R beat changed while held");

  // ==========================================================================
  // FIFOs
  // ==========================================================================

  write_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (wq_push & wq_full) == '0)
  else $error("push into a full bank write queue");

  r_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_fifo_push && r_fifo_full))
  else $error("push into a full R queue");

  // The write queues are sized to fill only behind the beats in flight.
  write_queue_fills :
  cover property (@(posedge clk) disable iff (!rst_n) |wq_full);

  // ==========================================================================
  // Blocks, written once per allocation
  // ==========================================================================

  for (genvar l = 0; l < SEGS; l++) begin : g_lane
    for (genvar k = 0; k < 2; k++) begin : g_write
      block_queued_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          d_write[l][k] |-> !blk_queued[d_write_block[l][k]] && !blk_written[d_write_block[l][k]])
      else $error("block %0d queued twice in one allocation", d_write_block[l][k]);
    end

    lane_blocks_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
        (d_write[l][0] && d_write[l][1]) |->
        (d_write_block[l][0][BANK_W-1:0] != d_write_block[l][1][BANK_W-1:0]))
    else $error("two blocks of one piece in one bank");
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    block_written_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_write[b] |-> blk_queued[bank_write_block[b]] && !blk_written[bank_write_block[b]])
    else $error("block %0d written twice in one allocation", bank_write_block[b]);
  end

  beat_blocks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_read[0] && bank_read[1]) |->
      (bank_read_block[0][BANK_W-1:0] != bank_read_block[1][BANK_W-1:0]))
  else $error("both blocks of one beat in one bank");

  for (genvar k = 0; k < 2; k++) begin : g_drain
    read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_read[k] |-> blk_written[bank_read_block[k]])
    else $error("drain read block %0d before its write", bank_read_block[k]);

    free_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        blk_free[k] |-> !blk_queued[blk_free_block[k]])
    else $error("block %0d freed with a write still queued", blk_free_block[k]);
  end

  // ==========================================================================
  // Blocks, freed once per chunk
  // ==========================================================================

  // Every block that holds a byte of a DMA chunk is owed from the chunk's
  // context write until the drain frees it, whether the chunk completed or
  // was retired, and the tag is released only once its blocks are all back.
  localparam int OWED_W    = $clog2(CHUNK_MAX_BLKS + 2);
  localparam int DMA_IDX_W = $clog2(NUM_TAGS);
  localparam int CTX_END_W = CHUNK_BYTES_W + 1;

  logic [  BLK_NUM-1:0]                blk_owed;
  logic [  BLK_NUM-1:0][DMA_IDX_W-1:0] blk_owner;
  logic [ NUM_TAGS-1:0][   OWED_W-1:0] tag_owed;
  logic [ NUM_TAGS-1:0][   OWED_W-1:0] tag_owed_next;
  logic [CTX_END_W-1:0]                ctx_end;
  logic [   OWED_W-1:0]                ctx_span;
  logic                                ctx_dma;

  assign ctx_end  = CTX_END_W'(ctx_addr[BLK_SHIFT-1:0]) + CTX_END_W'(ctx_bytes) + CTX_END_W'(BLK_BYTES - 1);
  assign ctx_span = (ctx_end >> BLK_SHIFT) > CTX_END_W'(CHUNK_MAX_BLKS) ? '1 : OWED_W'(ctx_end >> BLK_SHIFT);
  assign ctx_dma  = ctx_valid && !ctx_internal && 32'(ctx_tag) < NUM_TAGS;

  always_comb begin
    tag_owed_next = tag_owed;
    for (int k = 0; k < 2; k++) begin
      if (blk_free[k] && blk_owed[blk_free_block[k]]) begin
        tag_owed_next[blk_owner[blk_free_block[k]]] =
            tag_owed_next[blk_owner[blk_free_block[k]]] - 1'b1;
      end
    end
    if (ctx_dma) begin
      tag_owed_next[DMA_IDX_W'(ctx_tag)] = ctx_span;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blk_owed <= '0;
      tag_owed <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (blk_free[k]) begin
          blk_owed[blk_free_block[k]] <= 1'b0;
        end
      end
      if (ctx_dma) begin
        for (int p = 0; p < CHUNK_MAX_BLKS; p++) begin
          if (OWED_W'(p) < ctx_span) begin
            blk_owed[ctx_blocks[p]]  <= 1'b1;
            blk_owner[ctx_blocks[p]] <= DMA_IDX_W'(ctx_tag);
          end
        end
      end
      tag_owed <= tag_owed_next;
    end
  end

  chunk_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_dma |-> ctx_span != '0 && ctx_span <= OWED_W'(CHUNK_MAX_BLKS))
  else $error("chunk of tag %0d spans more than eight blocks", ctx_tag);

  for (genvar k = 0; k < 2; k++) begin : g_owed
    block_freed_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        blk_free[k] |-> blk_owed[blk_free_block[k]])
    else $error("block %0d freed while no chunk holds it", blk_free_block[k]);
  end

  free_blocks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (&blk_free) |-> (blk_free_block[0] != blk_free_block[1]))
  else $error("one block freed on both drain lanes");

  for (genvar k = 0; k < SEGS; k++) begin : g_back
    blocks_back_at_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        (release_valid[k] && 32'(release_tag[k]) < NUM_TAGS) |->
        tag_owed_next[DMA_IDX_W'(release_tag[k])] == '0)
    else $error("tag %0d released with blocks not freed", release_tag[k]);
  end

  // ==========================================================================
  // Tags and slots, each given back once
  // ==========================================================================

  logic [CTX_DEPTH-1:0] tag_live;
  logic [ RD_SLOTS-1:0] slot_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_live  <= '0;
      slot_live <= '0;
    end else begin
      for (int k = 0; k < SEGS; k++) begin
        if (release_valid[k] && 32'(release_tag[k]) < CTX_DEPTH) begin
          tag_live[CTX_IDX_W'(release_tag[k])] <= 1'b0;
        end
      end
      if (ctx_valid && 32'(ctx_tag) < CTX_DEPTH) begin
        tag_live[CTX_IDX_W'(ctx_tag)] <= 1'b1;
      end
      if (slot_free_valid) begin
        slot_live[slot_free] <= 1'b0;
      end
      if (open_valid) begin
        slot_live[open_slot] <= 1'b1;
      end
    end
  end

  for (genvar k = 0; k < SEGS; k++) begin : g_release
    tag_released_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[k] |-> (32'(release_tag[k]) < CTX_DEPTH) && tag_live[CTX_IDX_W'(release_tag[k])])
    else $error("tag %0d released while not allocated", release_tag[k]);
  end

  release_lanes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (&release_valid) |-> (release_tag[0] != release_tag[1]))
  else $error("one tag released on both lanes");

  tag_allocated_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid |-> (32'(ctx_tag) < CTX_DEPTH) && !tag_live[CTX_IDX_W'(ctx_tag)])
  else $error("context written for live tag %0d", ctx_tag);

  slot_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free_valid |-> slot_live[slot_free])
  else $error("slot %0d freed while not open", slot_free);

  slot_opened_free :
  assert property (@(posedge clk) disable iff (!rst_n) open_valid |-> !slot_live[open_slot])
  else $error("slot %0d opened twice", open_slot);

  // ==========================================================================
  // Picks, once per slot after its last context
  // ==========================================================================

  // The drain follows the tag list of a picked slot for exactly the chunks
  // written, so its block frees rest on these.
  logic [RD_SLOTS-1:0]                     slot_picked;
  logic [RD_SLOTS-1:0][BURST_CHUNKS_W-1:0] slot_chunks;
  logic                                    pick_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_picked <= '0;
      slot_chunks <= '0;
      pick_room   <= 1'b0;
    end else begin
      pick_room <= pick_ready;
      if (ctx_valid && !ctx_internal) begin
        slot_chunks[ctx_slot] <= slot_chunks[ctx_slot] + 1'b1;
      end
      if (pick_valid) begin
        slot_picked[pick_slot] <= 1'b1;
      end
      if (open_valid) begin
        slot_picked[open_slot] <= 1'b0;
        slot_chunks[open_slot] <= '0;
      end
    end
  end

  pick_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid |-> slot_live[pick_slot] && !slot_picked[pick_slot] && pick_room)
  else $error("slot %0d picked twice or without room", pick_slot);

  pick_chunk_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid |-> (pick_chunks == slot_chunks[pick_slot]) && (!pick_error || pick_chunks == '0))
  else $error("slot %0d picked with %0d chunks", pick_slot, pick_chunks);

  ctx_before_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctx_valid && !ctx_internal) |-> !slot_picked[ctx_slot] &&
      !(pick_valid && pick_slot == ctx_slot))
  else $error("context of slot %0d after its pick", ctx_slot);

  // ==========================================================================
  // R bursts, whole and not interleaved
  // ==========================================================================

  logic [ RD_SLOTS-1:0][AXI_LEN_W-1:0] slot_len;
  logic                                burst_open;
  logic [ DMA_ID_W-1:0]                burst_id;
  logic [AXI_LEN_W-1:0]                burst_beats;

  always_ff @(posedge clk) begin
    if (open_valid) begin
      slot_len[open_slot] <= open_len;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_open  <= 1'b0;
      burst_beats <= '0;
    end else if (rvalid && rready) begin
      burst_open  <= !rlast;
      burst_id    <= rid;
      burst_beats <= rlast ? '0 : burst_beats + 1'b1;
    end
  end

  r_not_interleaved :
  assert property (@(posedge clk) disable iff (!rst_n) (rvalid && burst_open) |-> (rid == burst_id))
  else $error("R burst of ID %0d interleaved with ID %0d", burst_id, rid);

  r_last_on_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid |-> (rlast == (burst_beats == slot_len[r_slot])))
  else $error("RLAST on beat %0d of a burst of %0d", burst_beats, slot_len[r_slot] + 1);

  // ==========================================================================
  // Input order the buffer relies on
  // ==========================================================================

  logic                           prev_ctx;
  logic [             SLOT_W-1:0] prev_ctx_slot;
  logic [BURST_CHUNK_INDEX_W-1:0] prev_ctx_chunk;
  logic                           tail_open;
  logic [              TAG_W-1:0] tail_tag;
  logic [       LANE_PIECE_W-1:0] tail_piece;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_ctx  <= 1'b0;
      tail_open <= 1'b0;
    end else begin
      if (ctx_valid && !ctx_internal) begin
        prev_ctx       <= 1'b1;
        prev_ctx_slot  <= ctx_slot;
        prev_ctx_chunk <= ctx_chunk;
      end
      if (lane_valid[1] && lane_ready) begin
        tail_open  <= !lane_last[1];
        tail_tag   <= lane_hdr[1].tag;
        tail_piece <= lane_piece[1];
      end else if (lane_valid[0] && lane_ready) begin
        tail_open <= 1'b0;
      end
    end
  end

  ctx_in_chunk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctx_valid && !ctx_internal && ctx_chunk != '0) |->
      prev_ctx && (prev_ctx_slot == ctx_slot) && (prev_ctx_chunk + BURST_CHUNK_INDEX_W'(1) == ctx_chunk))
  else $error("context of slot %0d chunk %0d out of order", ctx_slot, ctx_chunk);

  piece_follows_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_valid[0] && lane_ready && !lane_first[0]) |->
      tail_open && (tail_tag == lane_hdr[0].tag) && (tail_piece + LANE_PIECE_W'(1) == lane_piece[0]))
  else $error("lane 0 continues no completion");

  piece_follows_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_valid[1] && lane_ready && !lane_first[1]) |->
      lane_valid[0] && !lane_last[0] && (lane_hdr[0].tag == lane_hdr[1].tag) &&
      (lane_piece[0] + LANE_PIECE_W'(1) == lane_piece[1]))
  else $error("lane 1 continues no completion");

endmodule

bind ebl_cpl_buf ebl_cpl_buf_chk #(
    .NUM_TAGS   (NUM_TAGS),
    .CTX_DEPTH  (CTX_DEPTH),
    .RDBUF_BYTES(RDBUF_BYTES),
    .BLK_ID_W   (BLK_ID_W)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .lane_ready      (lane_ready),
    .bank_room       (u_bank.room),
    .bank_running    (u_bank.running),
    .lane_valid      (cpl.valid),
    .lane_first      (cpl.first),
    .lane_last       (cpl.last),
    .lane_piece      (cpl.piece),
    .lane_hdr        (cpl.hdr),
    .lane_data       (cpl.data),
    .open_valid      (rdctx.open_valid),
    .open_slot       (rdctx.open_slot),
    .open_len        (rdctx.open_len),
    .ctx_valid       (rdctx.ctx_valid),
    .ctx_tag         (rdctx.ctx_tag),
    .ctx_internal    (rdctx.ctx_internal),
    .ctx_slot        (rdctx.ctx_slot),
    .ctx_chunk       (rdctx.ctx_chunk),
    .ctx_bytes       (rdctx.ctx_bytes),
    .ctx_addr        (rdctx.ctx_addr),
    .ctx_blocks      (rdctx.ctx_blocks),
    .release_valid   (rdctx.release_valid),
    .release_tag     (rdctx.release_tag),
    .slot_free_valid (rdctx.slot_free_valid),
    .slot_free       (rdctx.slot_free),
    .pick_valid      (pick_valid),
    .pick_slot       (pick_slot),
    .pick_chunks     (pick_chunks),
    .pick_error      (pick_error),
    .pick_ready      (pick_ready),
    .rvalid          (axi_r.rvalid),
    .rready          (axi_r.rready),
    .rid             (axi_r.rid),
    .rdata           (axi_r.rdata),
    .rresp           (axi_r.rresp),
    .rlast           (axi_r.rlast),
    .r_slot          (r_slot),
    .r_fifo_push     (r_fifo_push),
    .r_fifo_full     (r_fifo_full),
    .d_write         (d_write),
    .d_write_block   (d_write_block),
    .wq_push         (wq_push),
    .wq_full         (wq_full),
    .bank_write      (bank_write),
    .bank_write_block(bank_write_block),
    .bank_read       (bank_read),
    .bank_read_block (bank_read_block),
    .blk_free        (blk_free),
    .blk_free_block  (blk_free_block),
    .blk_queued      (blk_queued),
    .blk_written     (blk_written)
);
