// ============================================================================
// ebl_dma_pkg.sv : widths and fields of the DMA requester
// ============================================================================

package ebl_dma_pkg;
  import ebl_pkg::*;

  // ==========================================================================
  // Counts
  // ==========================================================================

  localparam int REG_W         = 32;
  localparam int STATUS_W      = REG_W;
  localparam int LINE_COUNT_W  = $clog2(WLINES + 1);
  localparam int BLK_COUNT_W   = 13;
  localparam int BURST_TAGS_W  = $clog2(BURST_MAX_TAGS + 1);
  localparam int BURST_BLKS_W  = $clog2(BURST_MAX_BLKS + 1);
  localparam int CHUNK_BLKS_W  = $clog2(CHUNK_MAX_BLKS + 1);
  localparam int ORDER_COUNT_W = 16;
  localparam int CHUNK_INDEX_W = $clog2(BURST_MAX_TAGS);
  localparam int PAGE_LINES_W  = $clog2((1 << PAGE_SHIFT) / DMA_STRB_W + 1);

  // ==========================================================================
  // Fields
  // ==========================================================================

  localparam int LINE_INDEX_W = PAGE_SHIFT - LINE_OFFSET_W;
  localparam int SHIFT_W      = $clog2(PAGE_SHIFT + 1);
  localparam int MPS_W        = 3;
  localparam int MRRS_W       = 3;

  // ==========================================================================
  // Lanes and stages
  // ==========================================================================

  localparam int LOOK_STAGES    = 3;
  localparam int WR_RELEASES    = 3;
  localparam int FENCE_RELEASES = WR_RELEASES + SEGS + 1;

  // ==========================================================================
  // Tag states
  // ==========================================================================

  typedef enum logic [1:0] {
    TS_FREE,
    TS_RSV,
    TS_SENT,
    TS_QUAR
  } tag_state_e;

endpackage
