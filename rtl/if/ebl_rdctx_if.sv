// ============================================================================
// ebl_rdctx_if.sv : read slots and tag contexts to the buffer
// ============================================================================

interface ebl_rdctx_if #(
    parameter int BLK_ID_W = 11
);
  import ebl_pkg::*;

  // Read slot link at AR
  logic                                                   open_valid;
  logic           [             SLOT_W-1:0]               open_slot;
  logic           [           DMA_ID_W-1:0]               open_id;
  logic           [          AXI_LEN_W-1:0]               open_len;
  logic           [               LA_W-1:0]               open_addr;
  logic           [             FUNC_W-1:0]               open_func;

  // Slot reservation or direct answer
  logic                                                   arm_valid;
  logic           [             SLOT_W-1:0]               arm_slot;
  logic           [     BURST_CHUNKS_W-1:0]               arm_chunks;
  logic                                                   arm_error;

  // Static tag context
  logic                                                   ctx_valid;
  logic           [              TAG_W-1:0]               ctx_tag;
  logic                                                   ctx_internal;
  ebl_itag_dest_e                                         ctx_dest;
  logic           [             FUNC_W-1:0]               ctx_func;
  logic           [             SLOT_W-1:0]               ctx_slot;
  logic           [BURST_CHUNK_INDEX_W-1:0]               ctx_chunk;
  logic           [     BURST_OFFSET_W-1:0]               ctx_offset;
  logic           [      CHUNK_BYTES_W-1:0]               ctx_bytes;
  logic           [               LA_W-1:0]               ctx_addr;
  logic           [     CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] ctx_blocks;

  // Retire lane
  logic                                                   retire_valid;
  logic           [              TAG_W-1:0]               retire_tag;
  ebl_retire_e                                            retire_reason;

  // Contexts given back
  logic           [               SEGS-1:0]               release_valid;
  logic           [               SEGS-1:0][   TAG_W-1:0] release_tag;
  logic           [               SEGS-1:0]               release_quarantine;

  // Drained blocks and slots
  logic           [               SEGS-1:0]               free_valid;
  logic           [               SEGS-1:0][BLK_ID_W-1:0] free_block;
  logic                                                   slot_free_valid;
  logic           [             SLOT_W-1:0]               slot_free;

  modport mgr(
      output open_valid,
      output open_slot,
      output open_id,
      output open_len,
      output open_addr,
      output open_func,
      output arm_valid,
      output arm_slot,
      output arm_chunks,
      output arm_error,
      output ctx_valid,
      output ctx_tag,
      output ctx_internal,
      output ctx_dest,
      output ctx_func,
      output ctx_slot,
      output ctx_chunk,
      output ctx_offset,
      output ctx_bytes,
      output ctx_addr,
      output ctx_blocks,
      output retire_valid,
      output retire_tag,
      output retire_reason,
      input release_valid,
      input release_tag,
      input release_quarantine,
      input free_valid,
      input free_block,
      input slot_free_valid,
      input slot_free
  );

  modport buffer(
      input open_valid,
      input open_slot,
      input open_id,
      input open_len,
      input open_addr,
      input open_func,
      input arm_valid,
      input arm_slot,
      input arm_chunks,
      input arm_error,
      input ctx_valid,
      input ctx_tag,
      input ctx_internal,
      input ctx_dest,
      input ctx_func,
      input ctx_slot,
      input ctx_chunk,
      input ctx_offset,
      input ctx_bytes,
      input ctx_addr,
      input ctx_blocks,
      input retire_valid,
      input retire_tag,
      input retire_reason,
      output release_valid,
      output release_tag,
      output release_quarantine,
      output free_valid,
      output free_block,
      output slot_free_valid,
      output slot_free
  );
endinterface
