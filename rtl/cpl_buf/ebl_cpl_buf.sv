// ============================================================================
// ebl_cpl_buf.sv : completion reassembly buffer
// ============================================================================

module ebl_cpl_buf
  import ebl_pkg::*;
#(
    parameter int NF          = 33,
    parameter int NUM_TAGS    = 512,
    parameter int RDBUF_BYTES = 131072,
    parameter int BLK_ID_W    = $clog2(RDBUF_BYTES / BLK_BYTES)
) (
    input  logic                           clk,
    input  logic                           rst_n,
           ebl_func_if.unit                func,
    output logic                  [NF-1:0] flr_ack,
           ebl_cpl_lane_if.dst             cpl,
           ebl_rdctx_if.buffer             rdctx,
           ebl_axi_dma_if.rd_chan          axi_r,
           ebl_icpl_if.src                 icpl_walk,
           ebl_icpl_if.src                 icpl_inval,
           ebl_err_ev_if.src               err0,
           ebl_err_ev_if.src               err1,
           ebl_err_ev_if.src               err_tmo
);

  localparam int ITAGS       = int_pool(NF);
  localparam int CTX_DEPTH   = NUM_TAGS + ITAGS;
  localparam int CTX_IDX_W   = $clog2(CTX_DEPTH);
  localparam int DMA_IDX_W   = $clog2(NUM_TAGS);
  localparam int ITAG_W      = $clog2(ITAGS);
  localparam int BLK_NUM     = RDBUF_BYTES / BLK_BYTES;
  localparam int BANKS       = 8;
  localparam int WQ_INFLIGHT = 5;
  // One entry accepts a beat and the rest hold beats already past the
  // decision.
  localparam int WQ_DEPTH    = WQ_INFLIGHT + 1;
  localparam int DONE_SRCS   = SEGS + 1;
  localparam int LIVE_TAG_W  = $clog2(CTX_DEPTH + 1);
  localparam int LIVE_SLOT_W = $clog2(RD_SLOTS + 1);

  // ==========================================================================
  // Interface to flat signals
  // ==========================================================================

  logic                              lane_ready;
  logic                              bank_ready;
  logic [     SEGS-1:0]              lane_accept;
  logic [     SEGS-1:0][DWIDX_W-1:0] lane_shift;
  logic [       NF-1:0][  RID_W-1:0] func_rid;
  logic                              ctx_in_range;
  logic [CTX_IDX_W-1:0]              ctx_tag;
  logic                              dma_ctx;

  assign lane_ready  = rst_n && bank_ready;
  assign cpl.ready   = lane_ready;
  assign lane_accept = cpl.valid & {SEGS{lane_ready}};
  assign func_rid    = func.rid;

  for (genvar l = 0; l < SEGS; l++) begin : g_lane_shift
    assign lane_shift[l] = cpl.hdr[l].lower_addr[BLK_SHIFT-1:2];
  end

  // Unused completion fields
  logic unused_fields;
  assign unused_fields = ^{cpl.last_dw, rdctx.ctx_offset, rdctx.open_addr};

  assign ctx_in_range = (32'(rdctx.ctx_tag) < CTX_DEPTH);
  assign ctx_tag      = CTX_IDX_W'(rdctx.ctx_tag);
  assign dma_ctx      = rdctx.ctx_valid && !rdctx.ctx_internal;

  // ==========================================================================
  // Checks and context look-up
  // ==========================================================================

  logic        [     SEGS-1:0][     CTX_IDX_W-1:0]               read_tag;
  logic        [CTX_IDX_W-1:0]                                   read_retire_tag;
  logic        [     SEGS-1:0]                                   c_valid;
  logic        [     SEGS-1:0]                                   c_first;
  logic        [     SEGS-1:0]                                   c_last;
  logic        [     SEGS-1:0]                                   c_malformed;
  logic        [     SEGS-1:0][  LANE_PIECE_W-1:0]               c_piece;
  logic        [     SEGS-1:0][     CTX_IDX_W-1:0]               c_tag;
  logic        [     SEGS-1:0]                                   c_in_range;
  logic        [     SEGS-1:0][  CPL_STATUS_W-1:0]               c_status;
  logic        [     SEGS-1:0]                                   c_poisoned;
  logic        [     SEGS-1:0]                                   c_rid_ok;
  logic        [     SEGS-1:0][        FUNC_W-1:0]               c_rid_func;
  logic        [     SEGS-1:0]                                   c_place_ok;
  logic        [     SEGS-1:0][CHUNK_MAX_BLKS-1:0]               c_claim;
  logic        [     SEGS-1:0][CHUNK_MAX_BLKS-1:0]               c_expect;
  logic        [     SEGS-1:0][   CHUNK_BLK_W-1:0]               c_first_blk;
  logic        [     SEGS-1:0][  CPL_PIECES_W-1:0]               c_pieces;
  logic        [     SEGS-1:0]                                   c_extra;
  logic        [     SEGS-1:0]                                   c_internal;
  logic        [     SEGS-1:0]                                   c_dest;
  logic        [     SEGS-1:0][        SLOT_W-1:0]               c_slot;
  logic        [     SEGS-1:0][        FUNC_W-1:0]               c_func;
  logic        [     SEGS-1:0][CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] c_blocks;
  logic        [     SEGS-1:0][         HDR_W-1:0]               c_raw_hdr;
  logic                                                          rc_valid;
  logic        [CTX_IDX_W-1:0]                                   rc_tag;
  logic                                                          rc_in_range;
  ebl_retire_e                                                   rc_reason;
  logic                                                          rc_internal;
  logic                                                          rc_dest;
  logic        [   SLOT_W-1:0]                                   rc_slot;
  logic        [   FUNC_W-1:0]                                   rc_func;

  ebl_cpl_buf_check #(
      .NF       (NF),
      .NUM_TAGS (NUM_TAGS),
      .BLK_ID_W (BLK_ID_W),
      .CTX_DEPTH(CTX_DEPTH),
      .CTX_IDX_W(CTX_IDX_W)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .lane_accept    (lane_accept),
      .lane_first     (cpl.first),
      .lane_last      (cpl.last),
      .lane_malformed (cpl.malformed),
      .lane_piece     (cpl.piece),
      .lane_hdr       (cpl.hdr),
      .lane_raw_hdr   (cpl.raw_hdr),
      .func_rid       (func_rid),
      .ctx_valid      (rdctx.ctx_valid && ctx_in_range),
      .ctx_tag        (ctx_tag),
      .ctx_internal   (rdctx.ctx_internal),
      .ctx_dest       (rdctx.ctx_dest),
      .ctx_func       (rdctx.ctx_func),
      .ctx_slot       (rdctx.ctx_slot),
      .ctx_bytes      (rdctx.ctx_bytes),
      .ctx_addr       (rdctx.ctx_addr),
      .ctx_blocks     (rdctx.ctx_blocks),
      .retire_valid   (rdctx.retire_valid),
      .retire_tag     (rdctx.retire_tag),
      .retire_reason  (rdctx.retire_reason),
      .read_tag       (read_tag),
      .read_retire_tag(read_retire_tag),
      .c_valid        (c_valid),
      .c_first        (c_first),
      .c_last         (c_last),
      .c_malformed    (c_malformed),
      .c_piece        (c_piece),
      .c_tag          (c_tag),
      .c_in_range     (c_in_range),
      .c_status       (c_status),
      .c_poisoned     (c_poisoned),
      .c_rid_ok       (c_rid_ok),
      .c_rid_func     (c_rid_func),
      .c_place_ok     (c_place_ok),
      .c_claim        (c_claim),
      .c_expect       (c_expect),
      .c_first_blk    (c_first_blk),
      .c_pieces       (c_pieces),
      .c_extra        (c_extra),
      .c_internal     (c_internal),
      .c_dest         (c_dest),
      .c_slot         (c_slot),
      .c_func         (c_func),
      .c_blocks       (c_blocks),
      .c_raw_hdr      (c_raw_hdr),
      .rc_valid       (rc_valid),
      .rc_tag         (rc_tag),
      .rc_in_range    (rc_in_range),
      .rc_reason      (rc_reason),
      .rc_internal    (rc_internal),
      .rc_dest        (rc_dest),
      .rc_slot        (rc_slot),
      .rc_func        (rc_func)
  );

  // ==========================================================================
  // Realignment
  // ==========================================================================

  logic [SEGS-1:0][SEG_W-1:0] d_main;
  logic [SEGS-1:0][SEG_W-1:0] d_extra;

  ebl_cpl_buf_align u_align (
      .clk        (clk),
      .rst_n      (rst_n),
      .lane_accept(lane_accept),
      .lane_first (cpl.first),
      .lane_shift (lane_shift),
      .lane_data  (cpl.data),
      .d_main     (d_main),
      .d_extra    (d_extra)
  );

  // ==========================================================================
  // Tag state
  // ==========================================================================

  logic             [     SEGS-1:0]                              release_now;
  logic             [     SEGS-1:0][CTX_IDX_W-1:0]               release_now_tag;
  logic             [DMA_IDX_W-1:0]                              drain_tag;
  logic                                                          drain_okay;
  logic                                                          drain_quarantine;
  logic             [     SEGS-1:0][          1:0]               d_write;
  logic             [     SEGS-1:0][          1:0][BLK_ID_W-1:0] d_write_block;
  logic             [     SEGS-1:0]                              d_err_valid;
  logic             [     SEGS-1:0][   FUNC_W-1:0]               d_err_func;
  ebl_err_code_e    [     SEGS-1:0]                              d_err_code;
  logic             [     SEGS-1:0][    HDR_W-1:0]               d_err_hdr;
  logic             [DONE_SRCS-1:0]                              d_done;
  logic             [DONE_SRCS-1:0]                              d_done_internal;
  logic             [DONE_SRCS-1:0][   SLOT_W-1:0]               d_done_slot;
  logic             [DONE_SRCS-1:0][   ITAG_W-1:0]               d_done_itag;
  ebl_icpl_status_e [DONE_SRCS-1:0]                              d_done_status;
  logic             [DONE_SRCS-1:0]                              d_done_silent;
  logic             [DONE_SRCS-1:0]                              d_done_quarantine;
  logic             [DONE_SRCS-1:0]                              d_done_dest;
  logic             [DONE_SRCS-1:0][   FUNC_W-1:0]               d_done_func;
  logic                                                          d_timeout;
  logic             [   FUNC_W-1:0]                              d_timeout_func;
  logic             [    TAG_W-1:0]                              d_timeout_tag;

  ebl_cpl_buf_tags #(
      .NUM_TAGS (NUM_TAGS),
      .BLK_ID_W (BLK_ID_W),
      .CTX_DEPTH(CTX_DEPTH),
      .CTX_IDX_W(CTX_IDX_W),
      .DMA_IDX_W(DMA_IDX_W),
      .ITAG_W   (ITAG_W)
  ) u_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .read_tag         (read_tag),
      .read_retire_tag  (read_retire_tag),
      .c_valid          (c_valid),
      .c_first          (c_first),
      .c_last           (c_last),
      .c_malformed      (c_malformed),
      .c_piece          (c_piece),
      .c_tag            (c_tag),
      .c_in_range       (c_in_range),
      .c_status         (c_status),
      .c_poisoned       (c_poisoned),
      .c_rid_ok         (c_rid_ok),
      .c_rid_func       (c_rid_func),
      .c_place_ok       (c_place_ok),
      .c_claim          (c_claim),
      .c_expect         (c_expect),
      .c_first_blk      (c_first_blk),
      .c_pieces         (c_pieces),
      .c_extra          (c_extra),
      .c_internal       (c_internal),
      .c_dest           (c_dest),
      .c_slot           (c_slot),
      .c_func           (c_func),
      .c_blocks         (c_blocks),
      .c_raw_hdr        (c_raw_hdr),
      .rc_valid         (rc_valid),
      .rc_tag           (rc_tag),
      .rc_in_range      (rc_in_range),
      .rc_reason        (rc_reason),
      .rc_internal      (rc_internal),
      .rc_dest          (rc_dest),
      .rc_slot          (rc_slot),
      .rc_func          (rc_func),
      .ctx_valid        (rdctx.ctx_valid && ctx_in_range),
      .ctx_tag          (ctx_tag),
      .release_now      (release_now),
      .release_now_tag  (release_now_tag),
      .drain_tag        (drain_tag),
      .drain_okay       (drain_okay),
      .drain_quarantine (drain_quarantine),
      .d_write          (d_write),
      .d_write_block    (d_write_block),
      .d_err_valid      (d_err_valid),
      .d_err_func       (d_err_func),
      .d_err_code       (d_err_code),
      .d_err_hdr        (d_err_hdr),
      .d_done           (d_done),
      .d_done_internal  (d_done_internal),
      .d_done_slot      (d_done_slot),
      .d_done_itag      (d_done_itag),
      .d_done_status    (d_done_status),
      .d_done_silent    (d_done_silent),
      .d_done_quarantine(d_done_quarantine),
      .d_done_dest      (d_done_dest),
      .d_done_func      (d_done_func),
      .d_timeout        (d_timeout),
      .d_timeout_func   (d_timeout_func),
      .d_timeout_tag    (d_timeout_tag)
  );

  // ==========================================================================
  // Error events
  // ==========================================================================

  // Timeouts have a logger port of their own, so a completion never waits
  // behind the logging of a timeout.
  logic                      timeout_valid;
  logic         [FUNC_W-1:0] timeout_func;
  logic         [ RID_W-1:0] timeout_rid;
  logic         [ TAG_W-1:0] timeout_tag;
  ebl_req_raw_t              timeout_hdr;

  // Requester ID a cycle ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_valid <= 1'b0;
    end else begin
      timeout_valid <= d_timeout;
    end
  end

  always_ff @(posedge clk) begin
    timeout_func <= d_timeout_func;
    timeout_tag  <= d_timeout_tag;
    timeout_rid  <= '0;
    for (int f = 0; f < NF; f++) begin
      if (d_timeout_func == FUNC_W'(f)) begin
        timeout_rid <= func_rid[f];
      end
    end
  end

  assign err0.valid = d_err_valid[0];
  assign err0.func  = d_err_func[0];
  assign err0.code  = d_err_code[0];
  assign err0.hdr   = d_err_hdr[0];
  assign err1.valid = d_err_valid[1];
  assign err1.func  = d_err_func[1];
  assign err1.code  = d_err_code[1];
  assign err1.hdr   = d_err_hdr[1];

  // Timed-out request header
  always_comb begin
    timeout_hdr               = '0;
    timeout_hdr.dw0.fmt       = FMT_4DW_NODATA;
    timeout_hdr.dw0.pkt_type  = TYPE_MEM;
    timeout_hdr.dw0.t9        = timeout_tag[TAG_W-1];
    timeout_hdr.dw0.t8        = timeout_tag[TAG_W-2];
    timeout_hdr.dw1.requester = timeout_rid;
    timeout_hdr.dw1.tag       = timeout_tag[HDR_TAG_W-1:0];
  end

  assign err_tmo.valid = timeout_valid;
  assign err_tmo.func  = timeout_func;
  assign err_tmo.code  = ERR_CPL_TIMEOUT;
  assign err_tmo.hdr   = timeout_hdr;

  // ==========================================================================
  // Data SRAM
  // ==========================================================================

  logic [           1:0]               bank_read;
  logic [           1:0][BLK_ID_W-1:0] bank_read_block;
  logic [           1:0][   SEG_W-1:0] bank_read_data;
  logic [           1:0]               blk_free;
  logic [           1:0][BLK_ID_W-1:0] blk_free_block;
  logic [   BLK_NUM-1:0]               blk_queued;
  logic [   BLK_NUM-1:0]               blk_written;
  // Checker-only signals
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BANKS*SEGS-1:0]               wq_push;
  logic [BANKS*SEGS-1:0]               wq_full;
  logic [     BANKS-1:0]               bank_write;
  logic [     BANKS-1:0][BLK_ID_W-1:0] bank_write_block;
  /* verilator lint_on UNUSEDSIGNAL */

  ebl_cpl_buf_bank #(
      .RDBUF_BYTES(RDBUF_BYTES),
      .BLK_ID_W   (BLK_ID_W),
      .WQ_DEPTH   (WQ_DEPTH),
      .WQ_INFLIGHT(WQ_INFLIGHT),
      .BANKS      (BANKS)
  ) u_bank (
      .clk             (clk),
      .rst_n           (rst_n),
      .write           (d_write),
      .write_block     (d_write_block),
      .write_main      (d_main),
      .write_extra     (d_extra),
      .read            (bank_read),
      .read_block      (bank_read_block),
      .read_data       (bank_read_data),
      .free            (blk_free),
      .free_block      (blk_free_block),
      .blk_queued      (blk_queued),
      .blk_written     (blk_written),
      .lane_ready      (bank_ready),
      .wq_push         (wq_push),
      .wq_full         (wq_full),
      .bank_write      (bank_write),
      .bank_write_block(bank_write_block)
  );

  // ==========================================================================
  // Read order
  // ==========================================================================

  logic [     DONE_SRCS-1:0] slot_done;
  logic                      pick_ready;
  logic                      pick_valid;
  logic [        SLOT_W-1:0] pick_slot;
  logic [BURST_CHUNKS_W-1:0] pick_chunks;
  logic                      pick_error;

  assign slot_done = d_done & ~d_done_internal;

  ebl_cpl_buf_order #(
      .DONE_SRCS(DONE_SRCS)
  ) u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .open_valid (rdctx.open_valid),
      .open_slot  (rdctx.open_slot),
      .open_id    (rdctx.open_id),
      .arm_valid  (rdctx.arm_valid),
      .arm_slot   (rdctx.arm_slot),
      .arm_chunks (rdctx.arm_chunks),
      .arm_error  (rdctx.arm_error),
      .done       (slot_done),
      .done_slot  (d_done_slot),
      .pick_ready (pick_ready),
      .pick_valid (pick_valid),
      .pick_slot  (pick_slot),
      .pick_chunks(pick_chunks),
      .pick_error (pick_error)
  );

  // ==========================================================================
  // Drain
  // ==========================================================================

  logic              drain_release_valid;
  logic [ TAG_W-1:0] drain_release_tag;
  logic              drain_release_quarantine;
  logic [FUNC_W-1:0] drain_release_func;
  logic [FUNC_W-1:0] slot_free_func;
  // Checker-only signals
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOT_W-1:0] r_slot;
  logic              r_fifo_push;
  logic              r_fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */

  ebl_cpl_buf_drain #(
      .NUM_TAGS   (NUM_TAGS),
      .RDBUF_BYTES(RDBUF_BYTES),
      .BLK_ID_W   (BLK_ID_W),
      .CTX_IDX_W  (CTX_IDX_W),
      .DMA_IDX_W  (DMA_IDX_W)
  ) u_drain (
      .clk               (clk),
      .rst_n             (rst_n),
      .open_valid        (rdctx.open_valid),
      .open_slot         (rdctx.open_slot),
      .open_id           (rdctx.open_id),
      .open_len          (rdctx.open_len),
      .open_func         (rdctx.open_func),
      .ctx_valid         (dma_ctx),
      .ctx_tag           (DMA_IDX_W'(rdctx.ctx_tag)),
      .ctx_slot          (rdctx.ctx_slot),
      .ctx_chunk         (rdctx.ctx_chunk),
      .ctx_func          (rdctx.ctx_func),
      .ctx_bytes         (rdctx.ctx_bytes),
      .ctx_addr          (rdctx.ctx_addr),
      .ctx_blocks        (rdctx.ctx_blocks),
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
      .read              (bank_read),
      .read_block        (bank_read_block),
      .read_data         (bank_read_data),
      .free              (blk_free),
      .free_block        (blk_free_block),
      .release_now       (release_now[0]),
      .release_now_tag   (release_now_tag[0]),
      .release_valid     (drain_release_valid),
      .release_tag       (drain_release_tag),
      .release_quarantine(drain_release_quarantine),
      .release_func      (drain_release_func),
      .slot_free_valid   (rdctx.slot_free_valid),
      .slot_free         (rdctx.slot_free),
      .slot_free_func    (slot_free_func),
      .rvalid            (axi_r.rvalid),
      .rready            (axi_r.rready),
      .rid               (axi_r.rid),
      .rdata             (axi_r.rdata),
      .rresp             (axi_r.rresp),
      .rlast             (axi_r.rlast),
      .r_slot            (r_slot),
      .r_fifo_push       (r_fifo_push),
      .r_fifo_full       (r_fifo_full)
  );

  assign rdctx.free_valid = blk_free;
  assign rdctx.free_block = blk_free_block;

  // ==========================================================================
  // Internal completions
  // ==========================================================================

  logic              int_release_valid;
  logic [ TAG_W-1:0] int_release_tag;
  logic              int_release_quarantine;
  logic [FUNC_W-1:0] int_release_func;

  ebl_cpl_buf_icpl #(
      .NUM_TAGS (NUM_TAGS),
      .ITAGS    (ITAGS),
      .DONE_SRCS(DONE_SRCS),
      .ITAG_W   (ITAG_W),
      .CTX_IDX_W(CTX_IDX_W)
  ) u_icpl (
      .clk               (clk),
      .rst_n             (rst_n),
      .done              (d_done),
      .done_internal     (d_done_internal),
      .done_itag         (d_done_itag),
      .done_status       (d_done_status),
      .done_silent       (d_done_silent),
      .done_quarantine   (d_done_quarantine),
      .done_dest         (d_done_dest),
      .done_func         (d_done_func),
      .line              (d_main),
      .walk_valid        (icpl_walk.valid),
      .walk_tag          (icpl_walk.tag),
      .walk_status       (icpl_walk.status),
      .walk_data         (icpl_walk.data),
      .inval_valid       (icpl_inval.valid),
      .inval_tag         (icpl_inval.tag),
      .inval_status      (icpl_inval.status),
      .inval_data        (icpl_inval.data),
      .release_now       (release_now[1]),
      .release_now_tag   (release_now_tag[1]),
      .release_valid     (int_release_valid),
      .release_tag       (int_release_tag),
      .release_quarantine(int_release_quarantine),
      .release_func      (int_release_func)
  );

  assign rdctx.release_valid      = {int_release_valid, drain_release_valid};
  assign rdctx.release_tag        = {int_release_tag, drain_release_tag};
  assign rdctx.release_quarantine = {int_release_quarantine, drain_release_quarantine};

  // ==========================================================================
  // Function reset acknowledge
  // ==========================================================================

  logic [NF-1:0][ LIVE_TAG_W-1:0] live_tags;
  logic [NF-1:0][LIVE_SLOT_W-1:0] live_slots;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_tags  <= '0;
      live_slots <= '0;
      flr_ack    <= '0;
    end else begin
      for (int f = 0; f < NF; f++) begin
        logic [ LIVE_TAG_W-1:0] tags_up;
        logic [ LIVE_TAG_W-1:0] tags_down;
        logic [LIVE_SLOT_W-1:0] slots_up;
        logic [LIVE_SLOT_W-1:0] slots_down;

        tags_up = LIVE_TAG_W'(rdctx.ctx_valid && ctx_in_range && rdctx.ctx_func == FUNC_W'(f));
        tags_down = LIVE_TAG_W'(drain_release_valid && drain_release_func == FUNC_W'(f)) +
            LIVE_TAG_W'(int_release_valid && int_release_func == FUNC_W'(f));
        live_tags[f] <= live_tags[f] + tags_up - tags_down;

        slots_up   = LIVE_SLOT_W'(rdctx.open_valid && rdctx.open_func == FUNC_W'(f));
        slots_down = LIVE_SLOT_W'(rdctx.slot_free_valid && slot_free_func == FUNC_W'(f));
        live_slots[f] <= live_slots[f] + slots_up - slots_down;

        flr_ack[f] <= func.quiesce[f] && (live_tags[f] == '0) && (live_slots[f] == '0);
      end
    end
  end

endmodule
