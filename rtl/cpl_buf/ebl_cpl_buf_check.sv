// ============================================================================
// ebl_cpl_buf_check.sv : completion header checks and context lookup
// ============================================================================

module ebl_cpl_buf_check
  import ebl_pkg::*;
#(
    parameter int NF        = 33,
    parameter int NUM_TAGS  = 512,
    parameter int BLK_ID_W  = 11,
    parameter int CTX_DEPTH = NUM_TAGS + INT_TAGS,
    parameter int CTX_IDX_W = $clog2(CTX_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Completion lanes
    input logic         [SEGS-1:0]                   lane_accept,
    input logic         [SEGS-1:0]                   lane_first,
    input logic         [SEGS-1:0]                   lane_last,
    input logic         [SEGS-1:0]                   lane_malformed,
    input logic         [SEGS-1:0][LANE_PIECE_W-1:0] lane_piece,
    input ebl_cpl_hdr_t [SEGS-1:0]                   lane_hdr,
    input logic         [SEGS-1:0][       HDR_W-1:0] lane_raw_hdr,
    input logic         [  NF-1:0][       RID_W-1:0] func_rid,

    // static context writes
    input logic                                    ctx_valid,
    input logic [     CTX_IDX_W-1:0]               ctx_tag,
    input logic                                    ctx_internal,
    input logic                                    ctx_dest,
    input logic [        FUNC_W-1:0]               ctx_func,
    input logic [        SLOT_W-1:0]               ctx_slot,
    input logic [ CHUNK_BYTES_W-1:0]               ctx_bytes,
    input logic [          LA_W-1:0]               ctx_addr,
    input logic [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] ctx_blocks,

    // retire lane
    input logic                    retire_valid,
    input logic        [TAG_W-1:0] retire_tag,
    input ebl_retire_e             retire_reason,

    // Tags read this cycle
    output logic [     SEGS-1:0][CTX_IDX_W-1:0] read_tag,
    output logic [CTX_IDX_W-1:0]                read_retire_tag,

    // Lane results before tag update
    output logic [SEGS-1:0]                                   c_valid,
    output logic [SEGS-1:0]                                   c_first,
    output logic [SEGS-1:0]                                   c_last,
    output logic [SEGS-1:0]                                   c_malformed,
    output logic [SEGS-1:0][  LANE_PIECE_W-1:0]               c_piece,
    output logic [SEGS-1:0][     CTX_IDX_W-1:0]               c_tag,
    output logic [SEGS-1:0]                                   c_in_range,
    output logic [SEGS-1:0][  CPL_STATUS_W-1:0]               c_status,
    output logic [SEGS-1:0]                                   c_poisoned,
    output logic [SEGS-1:0]                                   c_rid_ok,
    output logic [SEGS-1:0][        FUNC_W-1:0]               c_rid_func,
    output logic [SEGS-1:0]                                   c_place_ok,
    output logic [SEGS-1:0][CHUNK_MAX_BLKS-1:0]               c_claim,
    output logic [SEGS-1:0][CHUNK_MAX_BLKS-1:0]               c_expect,
    output logic [SEGS-1:0][   CHUNK_BLK_W-1:0]               c_first_blk,
    output logic [SEGS-1:0][  CPL_PIECES_W-1:0]               c_pieces,
    output logic [SEGS-1:0]                                   c_extra,
    output logic [SEGS-1:0]                                   c_internal,
    output logic [SEGS-1:0]                                   c_dest,
    output logic [SEGS-1:0][        SLOT_W-1:0]               c_slot,
    output logic [SEGS-1:0][        FUNC_W-1:0]               c_func,
    output logic [SEGS-1:0][CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] c_blocks,
    output logic [SEGS-1:0][         HDR_W-1:0]               c_raw_hdr,

    // Retire results
    output logic                        rc_valid,
    output logic        [CTX_IDX_W-1:0] rc_tag,
    output logic                        rc_in_range,
    output ebl_retire_e                 rc_reason,
    output logic                        rc_internal,
    output logic                        rc_dest,
    output logic        [   SLOT_W-1:0] rc_slot,
    output logic        [   FUNC_W-1:0] rc_func
);

  localparam int BLOCKS_W    = CHUNK_MAX_BLKS * BLK_ID_W;
  localparam int LANE_CTX_W  = FUNC_W + 2 + SLOT_W + CHUNK_BYTES_W + LA_W + BLOCKS_W;
  localparam int RET_CTX_W   = FUNC_W + 2 + SLOT_W;
  localparam int RID_IDX_W   = (NF > 1) ? $clog2(NF) : 1;
  localparam int LEN_EFF_W   = LEN_W + 1;
  localparam int COVER_W     = LEN_EFF_W + 2;
  localparam int PIECE_SHIFT = $clog2(SEG_DW);
  localparam int EXPECT_W    = CHUNK_MAX_BLKS + 1;
  localparam int SPAN_MASK_W = 2 * CHUNK_MAX_BLKS;
  localparam int DW_BYTES    = DW_W / 8;

  // ==========================================================================
  // Input stage
  // ==========================================================================

  logic         [SEGS-1:0]                   a_valid;
  logic         [SEGS-1:0]                   a_first;
  logic         [SEGS-1:0]                   a_last;
  logic         [SEGS-1:0]                   a_malformed;
  logic         [SEGS-1:0][LANE_PIECE_W-1:0] a_piece;
  ebl_cpl_hdr_t [SEGS-1:0]                   a_hdr;
  logic         [SEGS-1:0][       HDR_W-1:0] a_raw_hdr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= '0;
    end else begin
      a_valid <= lane_accept;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < SEGS; l++) begin
      if (lane_accept[l]) begin
        a_first[l]     <= lane_first[l];
        a_last[l]      <= lane_last[l];
        a_malformed[l] <= lane_malformed[l];
        a_piece[l]     <= lane_piece[l];
        a_hdr[l]       <= lane_hdr[l];
        a_raw_hdr[l]   <= lane_raw_hdr[l];
      end
    end
  end

  logic                        ra_valid;
  logic        [CTX_IDX_W-1:0] ra_tag;
  logic                        ra_in_range;
  ebl_retire_e                 ra_reason;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ra_valid <= 1'b0;
    end else begin
      ra_valid <= retire_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_valid) begin
      ra_in_range <= (32'(retire_tag) < CTX_DEPTH);
      ra_tag      <= (32'(retire_tag) < CTX_DEPTH) ? CTX_IDX_W'(retire_tag) : '0;
      ra_reason   <= retire_reason;
    end
  end

  // ==========================================================================
  // Header-only terms
  // ==========================================================================

  logic [SEGS-1:0][   CTX_IDX_W-1:0] a_tag;
  logic [SEGS-1:0]                   a_in_range;
  logic [SEGS-1:0][      FUNC_W-1:0] a_rid_func;
  logic [SEGS-1:0][   LEN_EFF_W-1:0] a_len;
  logic [SEGS-1:0][     COVER_W-1:0] a_cover;
  logic [SEGS-1:0][CPL_PIECES_W-1:0] a_pieces;
  logic [SEGS-1:0][CPL_PIECES_W-1:0] a_span_blks;
  logic [SEGS-1:0]                   a_end_aligned;
  logic [SEGS-1:0]                   a_len_small;
  logic [SEGS-1:0][          NF-1:0] a_rid_match;
  logic [SEGS-1:0]                   a_rid_found;
  logic [SEGS-1:0][   RID_IDX_W-1:0] a_rid_idx;

  for (genvar l = 0; l < SEGS; l++) begin : g_rid
    for (genvar f = 0; f < NF; f++) begin : g_func
      assign a_rid_match[l][f] = (a_hdr[l].requester == func_rid[f]);
    end

    ebl_ffs2 #(
        .N(NF)
    ) u_rid_ffs (
        .vec  (a_rid_match[l]),
        .found(a_rid_found[l]),
        .idx  (a_rid_idx[l])
    );
  end

  always_comb begin
    for (int l = 0; l < SEGS; l++) begin
      logic [LEN_EFF_W-1:0] span;

      a_in_range[l] = (32'(a_hdr[l].tag) < CTX_DEPTH);
      a_tag[l] = a_in_range[l] ? CTX_IDX_W'(a_hdr[l].tag) : '0;
      a_rid_func[l] = a_rid_found[l] ? FUNC_W'(a_rid_idx[l]) : '0;

      a_len[l] = (a_hdr[l].length == '0) ? LEN_EFF_W'(MAX_PAYLOAD_DWS) : {1'b0, a_hdr[l].length};
      a_cover[l] = {a_len[l], 2'b00} - COVER_W'(a_hdr[l].lower_addr[1:0]);
      a_pieces[l] = CPL_PIECES_W'((a_len[l] - 1'b1) >> PIECE_SHIFT) + CPL_PIECES_W'(1);
      span = LEN_EFF_W'(a_hdr[l].lower_addr[BLK_SHIFT-1:2]) + a_len[l] - LEN_EFF_W'(1);
      a_span_blks[l] = CPL_PIECES_W'(span >> PIECE_SHIFT) + CPL_PIECES_W'(1);
      a_end_aligned[l] = ((a_hdr[l].lower_addr[BLK_SHIFT-1:2] + a_len[l][DWIDX_W-1:0]) == '0);
      a_len_small[l] = (a_len[l] <= LEN_EFF_W'(MAX_READ_BYTES / DW_BYTES));
    end
  end

  // ==========================================================================
  // Static context copies, one per reading lane
  // ==========================================================================

  logic [LANE_CTX_W-1:0]                 lane_ctx_wdata;
  logic [ RET_CTX_W-1:0]                 ret_ctx_wdata;
  logic [      SEGS-1:0][LANE_CTX_W-1:0] b_ctx;
  logic [ RET_CTX_W-1:0]                 rb_ctx;

  assign lane_ctx_wdata = {
    ctx_func, ctx_internal, ctx_dest, ctx_slot, ctx_bytes, ctx_addr, ctx_blocks
  };
  assign ret_ctx_wdata = {ctx_func, ctx_internal, ctx_dest, ctx_slot};

  for (genvar l = 0; l < SEGS; l++) begin : g_lane_ctx
    ebl_ram_1r1w #(
        .WIDTH(LANE_CTX_W),
        .DEPTH(CTX_DEPTH)
    ) u_ctx (
        .clk  (clk),
        .we   (ctx_valid),
        .waddr(ctx_tag),
        .wdata(lane_ctx_wdata),
        .re   (a_valid[l]),
        .raddr(a_tag[l]),
        .rdata(b_ctx[l])
    );
  end

  ebl_ram_1r1w #(
      .WIDTH(RET_CTX_W),
      .DEPTH(CTX_DEPTH)
  ) u_ret_ctx (
      .clk  (clk),
      .we   (ctx_valid),
      .waddr(ctx_tag),
      .wdata(ret_ctx_wdata),
      .re   (ra_valid),
      .raddr(ra_tag),
      .rdata(rb_ctx)
  );

  // ==========================================================================
  // Context stage
  // ==========================================================================

  logic [SEGS-1:0]                   b_valid;
  logic [SEGS-1:0]                   b_first;
  logic [SEGS-1:0]                   b_last;
  logic [SEGS-1:0]                   b_malformed;
  logic [SEGS-1:0][LANE_PIECE_W-1:0] b_piece;
  logic [SEGS-1:0][   CTX_IDX_W-1:0] b_tag;
  logic [SEGS-1:0]                   b_in_range;
  logic [SEGS-1:0][      FUNC_W-1:0] b_rid_func;
  logic [SEGS-1:0][CPL_STATUS_W-1:0] b_status;
  logic [SEGS-1:0]                   b_poisoned;
  logic [SEGS-1:0][        BC_W-1:0] b_byte_count;
  logic [SEGS-1:0][        LA_W-1:0] b_lower_addr;
  logic [SEGS-1:0][       RID_W-1:0] b_requester;
  logic [SEGS-1:0][     COVER_W-1:0] b_cover;
  logic [SEGS-1:0][CPL_PIECES_W-1:0] b_pieces;
  logic [SEGS-1:0][CPL_PIECES_W-1:0] b_span_blks;
  logic [SEGS-1:0]                   b_end_aligned;
  logic [SEGS-1:0]                   b_len_small;
  logic [SEGS-1:0][       HDR_W-1:0] b_raw_hdr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= '0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < SEGS; l++) begin
      if (a_valid[l]) begin
        b_first[l]       <= a_first[l];
        b_last[l]        <= a_last[l];
        b_malformed[l]   <= a_malformed[l];
        b_piece[l]       <= a_piece[l];
        b_tag[l]         <= a_tag[l];
        b_in_range[l]    <= a_in_range[l];
        b_rid_func[l]    <= a_rid_func[l];
        b_status[l]      <= a_hdr[l].status;
        b_poisoned[l]    <= a_hdr[l].ep;
        b_byte_count[l]  <= a_hdr[l].byte_count;
        b_lower_addr[l]  <= a_hdr[l].lower_addr;
        b_requester[l]   <= a_hdr[l].requester;
        b_cover[l]       <= a_cover[l];
        b_pieces[l]      <= a_pieces[l];
        b_span_blks[l]   <= a_span_blks[l];
        b_end_aligned[l] <= a_end_aligned[l];
        b_len_small[l]   <= a_len_small[l];
        b_raw_hdr[l]     <= a_raw_hdr[l];
      end
    end
  end

  logic                        rb_valid;
  logic        [CTX_IDX_W-1:0] rb_tag;
  logic                        rb_in_range;
  ebl_retire_e                 rb_reason;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rb_valid <= 1'b0;
    end else begin
      rb_valid <= ra_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ra_valid) begin
      rb_tag      <= ra_tag;
      rb_in_range <= ra_in_range;
      rb_reason   <= ra_reason;
    end
  end

  assign read_tag        = b_tag;
  assign read_retire_tag = rb_tag;

  // ==========================================================================
  // Place checks against the request
  // ==========================================================================

  logic [SEGS-1:0][        FUNC_W-1:0]               b_func;
  logic [SEGS-1:0]                                   b_internal;
  logic [SEGS-1:0]                                   b_dest;
  logic [SEGS-1:0][        SLOT_W-1:0]               b_slot;
  logic [SEGS-1:0][ CHUNK_BYTES_W-1:0]               b_bytes;
  logic [SEGS-1:0][          LA_W-1:0]               b_addr;
  logic [SEGS-1:0][CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] b_blocks;
  logic [SEGS-1:0]                                   b_rid_ok;
  logic [SEGS-1:0]                                   b_place_ok;
  logic [SEGS-1:0][CHUNK_MAX_BLKS-1:0]               b_claim;
  logic [SEGS-1:0][CHUNK_MAX_BLKS-1:0]               b_expect;
  logic [SEGS-1:0][   CHUNK_BLK_W-1:0]               b_first_blk;
  logic [SEGS-1:0]                                   b_extra;

  always_comb begin
    for (int l = 0; l < SEGS; l++) begin
      logic                     count_ok;
      logic [CHUNK_BYTES_W-1:0] offset;
      logic [         LA_W-1:0] expect_la;
      logic                     ends_request;
      logic [      COVER_W-1:0] excess;
      logic                     length_ok;
      logic [CHUNK_BYTES_W-1:0] start_pos;
      logic [CHUNK_BYTES_W-1:0] end_pos;
      logic [  CHUNK_BLK_W-1:0] tag_blks;
      logic [  SPAN_MASK_W-1:0] span_mask;
      logic [    RID_IDX_W-1:0] func_idx;

      {b_func[l], b_internal[l], b_dest[l], b_slot[l], b_bytes[l], b_addr[l], b_blocks[l]} = b_ctx[l];

      // Requester ID match
      func_idx = (32'(b_func[l]) < NF) ? RID_IDX_W'(b_func[l]) : '0;
      b_rid_ok[l] = (32'(b_func[l]) < NF) && (b_requester[l] == func_rid[func_idx]);

      // Placement within the request
      count_ok = (b_byte_count[l] != '0) && (b_byte_count[l] <= BC_W'(b_bytes[l]));
      offset = b_bytes[l] - CHUNK_BYTES_W'(b_byte_count[l]);
      expect_la = b_addr[l] + offset[LA_W-1:0];
      ends_request = (b_cover[l] >= COVER_W'(b_byte_count[l]));
      excess = b_cover[l] - COVER_W'(b_byte_count[l]);
      length_ok = b_len_small[l] && (ends_request ? (excess <= COVER_W'(DW_BYTES - 1)) : b_end_aligned[l]);
      b_place_ok[l] = count_ok && (b_lower_addr[l] == expect_la) && length_ok;

      // Request and completion blocks
      start_pos = CHUNK_BYTES_W'(b_addr[l][BLK_SHIFT-1:0]) + offset;
      end_pos = CHUNK_BYTES_W'(b_addr[l][BLK_SHIFT-1:0]) + b_bytes[l] - CHUNK_BYTES_W'(1);
      b_first_blk[l] = CHUNK_BLK_W'(start_pos >> BLK_SHIFT);
      tag_blks = CHUNK_BLK_W'(end_pos >> BLK_SHIFT) + CHUNK_BLK_W'(1);
      b_expect[l] = (tag_blks >= CHUNK_BLK_W'(CHUNK_MAX_BLKS)) ? '1 :
          CHUNK_MAX_BLKS'((EXPECT_W'(1) << tag_blks) - EXPECT_W'(1));
      span_mask = (b_span_blks[l] >= CPL_PIECES_W'(CHUNK_MAX_BLKS)) ? SPAN_MASK_W'({CHUNK_MAX_BLKS{1'b1}}) :
          SPAN_MASK_W'(((SPAN_MASK_W + 1)'(1) << b_span_blks[l]) - (SPAN_MASK_W + 1)'(1));
      b_claim[l] = CHUNK_MAX_BLKS'(span_mask << b_first_blk[l]);
      b_extra[l] = (b_span_blks[l] > b_pieces[l]);
    end
  end

  // ==========================================================================
  // Check stage
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid  <= '0;
      rc_valid <= 1'b0;
    end else begin
      c_valid  <= b_valid;
      rc_valid <= rb_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < SEGS; l++) begin
      if (b_valid[l]) begin
        c_first[l]     <= b_first[l];
        c_last[l]      <= b_last[l];
        c_malformed[l] <= b_malformed[l];
        c_piece[l]     <= b_piece[l];
        c_tag[l]       <= b_tag[l];
        c_in_range[l]  <= b_in_range[l];
        c_status[l]    <= b_status[l];
        c_poisoned[l]  <= b_poisoned[l];
        c_rid_ok[l]    <= b_rid_ok[l];
        c_rid_func[l]  <= b_rid_func[l];
        c_place_ok[l]  <= b_place_ok[l];
        c_claim[l]     <= b_claim[l];
        c_expect[l]    <= b_expect[l];
        c_first_blk[l] <= b_first_blk[l];
        c_pieces[l]    <= b_pieces[l];
        c_extra[l]     <= b_extra[l];
        c_internal[l]  <= b_internal[l];
        c_dest[l]      <= b_dest[l];
        c_slot[l]      <= b_slot[l];
        c_func[l]      <= b_func[l];
        c_blocks[l]    <= b_blocks[l];
        c_raw_hdr[l]   <= b_raw_hdr[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rb_valid) begin
      rc_tag                                   <= rb_tag;
      rc_in_range                              <= rb_in_range;
      rc_reason                                <= rb_reason;
      {rc_func, rc_internal, rc_dest, rc_slot} <= rb_ctx;
    end
  end

endmodule
