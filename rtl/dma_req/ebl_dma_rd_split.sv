// ============================================================================
// ebl_dma_rd_split.sv : read chunk splitter and context register
// ============================================================================

module ebl_dma_rd_split
  import ebl_pkg::*;
  import ebl_dma_pkg::*;
#(
    parameter int BLK_ID_W = 11,
    parameter int MRD_W    = 71
) (
    input logic clk,
    input logic rst_n,

    // reserved bursts
    input  logic                    push,
    input  logic [      FUNC_W-1:0] push_func,
    input  logic [      SLOT_W-1:0] push_slot,
    input  logic [  TICK_CNT_W-1:0] push_stamp,
    input  logic                    push_epoch,
    input  logic [       PFN_W-1:0] push_pfn,
    input  logic                    push_ns,
    input  logic [     SHIFT_W-1:0] push_shift,
    input  logic [  PAGE_SHIFT-1:0] push_start,
    input  logic [  PAGE_SHIFT-1:0] push_last,
    input  logic [  PAGE_SHIFT-1:0] push_first_last,
    input  logic [CHUNK_BLKS_W-1:0] push_first_blks,
    input  logic                    push_first_only,
    output logic                    room,
    input  logic                    arm_hold,

    // Blocks and tags
    output logic [  CHUNK_BLKS_W-1:0]               blk_alloc_num,
    input  logic                                    blk_ready,
    output logic                                    blk_alloc_go,
    input  logic [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] blk_alloc,
    output logic                                    tag_alloc,
    output logic [        FUNC_W-1:0]               tag_alloc_func,
    output logic [  CHUNK_BLKS_W-1:0]               tag_alloc_blocks,
    output logic [    TICK_CNT_W-1:0]               tag_alloc_stamp,
    output logic                                    tag_alloc_epoch,
    input  logic [         TAG_W-1:0]               tag_alloc_tag,

    // Internal contexts go first on the context port.
    input logic                               int_ctx_valid,
    input logic           [        TAG_W-1:0] int_ctx_tag,
    input ebl_itag_dest_e                     int_ctx_dest,
    input logic           [       FUNC_W-1:0] int_ctx_func,
    input logic           [LINE_OFFSET_W-1:0] int_ctx_addr,

    // contexts to the buffer
    output logic                                              ctx_valid,
    output logic           [         TAG_W-1:0]               ctx_tag,
    output logic                                              ctx_internal,
    output ebl_itag_dest_e                                    ctx_dest,
    output logic           [        FUNC_W-1:0]               ctx_func,
    output logic           [        SLOT_W-1:0]               ctx_slot,
    output logic           [ CHUNK_INDEX_W-1:0]               ctx_chunk,
    output logic           [    PAGE_SHIFT-1:0]               ctx_offset,
    output logic           [ CHUNK_BYTES_W-1:0]               ctx_bytes,
    output logic           [ LINE_OFFSET_W-1:0]               ctx_addr,
    output logic           [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] ctx_blocks,

    // reads to the issue lists
    output logic              issue_push,
    output logic [ TAG_W-1:0] issue_tag,
    output logic [FUNC_W-1:0] issue_func,
    output logic [ MRD_W-1:0] issue_info,

    // Slot arm
    output logic                    arm_valid,
    output logic [      SLOT_W-1:0] arm_slot,
    output logic [BURST_TAGS_W-1:0] arm_chunks
);

  // ==========================================================================
  // Reserved bursts
  // ==========================================================================

  typedef struct packed {
    logic [FUNC_W-1:0]       func;
    logic [SLOT_W-1:0]       slot;
    logic [TICK_CNT_W-1:0]   stamp;
    logic                    epoch;
    logic [PFN_W-1:0]        pfn;
    logic                    ns;
    logic [SHIFT_W-1:0]      shift;
    logic [PAGE_SHIFT-1:0]   start;
    logic [PAGE_SHIFT-1:0]   last;
    logic [PAGE_SHIFT-1:0]   first_last;
    logic [CHUNK_BLKS_W-1:0] first_blks;
    logic                    first_only;
  } burst_t;

  localparam int BURSTS        = 2;
  localparam int BURST_COUNT_W = $clog2(BURSTS + 1);

  burst_t                     push_burst;
  burst_t                     burst;
  logic                       burst_empty;
  logic   [BURST_COUNT_W-1:0] burst_count;
  logic                       burst_pop;

  assign push_burst = '{
          func: push_func,
          slot: push_slot,
          stamp: push_stamp,
          epoch: push_epoch,
          pfn: push_pfn,
          ns: push_ns,
          shift: push_shift,
          start: push_start,
          last: push_last,
          first_last: push_first_last,
          first_blks: push_first_blks,
          first_only: push_first_only
      };

  // Unused library outputs
  /* verilator lint_off PINCONNECTEMPTY */
  ebl_sync_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURSTS)
  ) u_burst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (push),
      .push_data(push_burst),
      .full     (),
      .pop      (burst_pop),
      .pop_data (burst),
      .empty    (burst_empty),
      .count    (burst_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A burst a cycle passes, because the splitter frees a slot as it fills one.
  assign room = (burst_count < BURST_COUNT_W'(BURSTS));

  // ==========================================================================
  // Chunk walk
  // ==========================================================================

  logic                     later;
  logic [   PAGE_SHIFT-1:0] walk_start;
  logic [   PAGE_SHIFT-1:0] walk_last;
  logic [ CHUNK_BLKS_W-1:0] walk_blks;
  logic                     walk_only;
  logic [CHUNK_INDEX_W-1:0] walk_index;
  logic [   PAGE_SHIFT-1:0] chunk_start;
  logic [   PAGE_SHIFT-1:0] chunk_last;
  logic [ CHUNK_BLKS_W-1:0] chunk_blks;
  logic                     chunk_final;
  logic [CHUNK_INDEX_W-1:0] chunk_index;
  logic [   PAGE_SHIFT-1:0] next_start;
  logic [   PAGE_SHIFT-1:0] next_bound;
  logic                     next_final;
  logic [   PAGE_SHIFT-1:0] next_last;
  logic [ CHUNK_BLKS_W-1:0] next_blks;
  logic                     ctx_room;
  logic                     go;

  // The first chunk comes with the burst. Each later one is worked out a
  // cycle ahead from the chunk before it.
  assign chunk_start = later ? walk_start : burst.start;
  assign chunk_last = later ? walk_last : burst.first_last;
  assign chunk_blks = later ? walk_blks : burst.first_blks;
  assign chunk_final = later ? walk_only : burst.first_only;
  assign chunk_index = later ? walk_index : '0;

  assign next_start = chunk_last + PAGE_SHIFT'(1);
  assign next_bound = next_start | PAGE_SHIFT'(((PAGE_SHIFT + 1)'(1) << burst.shift) - (PAGE_SHIFT + 1)'(1));
  assign next_final = (next_bound >= burst.last);
  assign next_last = next_final ? burst.last : next_bound;
  assign next_blks = CHUNK_BLKS_W'((next_last >> BLK_SHIFT) - (next_start >> BLK_SHIFT)) + CHUNK_BLKS_W'(1);

  assign go = !burst_empty && blk_ready && ctx_room && !(chunk_final && arm_hold);
  assign burst_pop = go && chunk_final;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      later <= 1'b0;
    end else if (go) begin
      later <= !chunk_final;
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      walk_start <= next_start;
      walk_last  <= next_last;
      walk_blks  <= next_blks;
      walk_only  <= next_final;
      walk_index <= chunk_index + CHUNK_INDEX_W'(1);
    end
  end

  assign blk_alloc_num    = burst_empty ? '0 : chunk_blks;
  assign blk_alloc_go     = go;
  assign tag_alloc        = go;
  assign tag_alloc_func   = burst.func;
  assign tag_alloc_blocks = chunk_blks;
  assign tag_alloc_stamp  = burst.stamp;
  assign tag_alloc_epoch  = burst.epoch;

  // ==========================================================================
  // Context register
  // ==========================================================================

  logic                                    own_valid;
  logic                                    own_send;
  logic                                    own_final;
  logic [         TAG_W-1:0]               own_tag;
  logic [        FUNC_W-1:0]               own_func;
  logic [        SLOT_W-1:0]               own_slot;
  logic [ CHUNK_INDEX_W-1:0]               own_chunk;
  logic [    PAGE_SHIFT-1:0]               own_offset;
  logic [ CHUNK_BYTES_W-1:0]               own_bytes;
  logic [ LINE_OFFSET_W-1:0]               own_addr;
  logic [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] own_blocks;
  logic [         MRD_W-1:0]               own_info;
  logic [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] load_blocks;
  logic [         MRD_W-1:0]               load_info;

  assign own_send = own_valid && !int_ctx_valid;
  assign ctx_room = !own_valid || own_send;

  always_comb begin
    for (int l = 0; l < CHUNK_MAX_BLKS; l++) begin
      load_blocks[l] = (l < int'(chunk_blks)) ? blk_alloc[l] : '0;
    end
  end

  // Memory read fields
  always_comb begin
    logic [LEN_W-1:0] dwords;
    logic [ BE_W-1:0] first_be;
    logic [ BE_W-1:0] last_be;
    dwords   = LEN_W'((chunk_last >> 2) - (chunk_start >> 2)) + LEN_W'(1);
    first_be = {BE_W{1'b1}} << chunk_start[1:0];
    last_be  = {BE_W{1'b1}} >> (2'd3 - chunk_last[1:0]);
    if (dwords == LEN_W'(1)) begin
      first_be = first_be & last_be;
      last_be  = 4'b0000;
    end
    load_info = {burst.pfn, chunk_start, dwords, first_be, last_be, burst.ns};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_valid <= 1'b0;
    end else begin
      own_valid <= go || (own_valid && !own_send);
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      own_tag    <= tag_alloc_tag;
      own_func   <= burst.func;
      own_slot   <= burst.slot;
      own_chunk  <= chunk_index;
      own_final  <= chunk_final;
      own_offset <= chunk_start - burst.start;
      own_bytes  <= CHUNK_BYTES_W'(chunk_last - chunk_start + PAGE_SHIFT'(1));
      own_addr   <= chunk_start[LINE_OFFSET_W-1:0];
      own_blocks <= load_blocks;
      own_info   <= load_info;
    end
  end

  assign ctx_valid    = int_ctx_valid || own_valid;
  assign ctx_tag      = int_ctx_valid ? int_ctx_tag : own_tag;
  assign ctx_internal = int_ctx_valid;
  assign ctx_dest     = int_ctx_valid ? int_ctx_dest : ITAG_WALK;
  assign ctx_func     = int_ctx_valid ? int_ctx_func : own_func;
  assign ctx_slot     = int_ctx_valid ? '0 : own_slot;
  assign ctx_chunk    = int_ctx_valid ? '0 : own_chunk;
  assign ctx_offset   = int_ctx_valid ? '0 : own_offset;
  assign ctx_bytes    = int_ctx_valid ? CHUNK_BYTES_W'(BLK_BYTES) : own_bytes;
  assign ctx_addr     = int_ctx_valid ? int_ctx_addr : own_addr;
  assign ctx_blocks   = int_ctx_valid ? '0 : own_blocks;

  assign issue_push   = own_send;
  assign issue_tag    = own_tag;
  assign issue_func   = own_func;
  assign issue_info   = own_info;

  assign arm_valid    = own_send && own_final;
  assign arm_slot     = own_slot;
  assign arm_chunks   = BURST_TAGS_W'(own_chunk) + BURST_TAGS_W'(1);

endmodule
