// ============================================================================
// ebl_xfence_rd_formal.sv : proof harness of the read count hand-off
// ============================================================================

module ebl_xfence_rd_formal
  import ebl_pkg::*;
#(
    parameter int NF       = 2,
    parameter int BLK_ID_W = 4,
    parameter int DESC_D_W = 84,
    parameter int XRES_W   = 45,
    parameter int MRD_W    = 71
) (
    input logic clk,
    input logic rst_n,

    input logic [        NF-1:0]            bme,
    input logic [        NF-1:0]            quiesce,
    input logic [        NF-1:0][      2:0] mrrs,
    input logic [TICK_CNT_W-1:0]            tick_count,
    input logic                             tick_step,
    input logic [        NF-1:0][TAG_W-1:0] tag_quota,
    input logic [        NF-1:0][     12:0] blk_quota,

    input logic                  pick_valid,
    input logic [    FUNC_W-1:0] pick_func,
    input logic                  pick_err,
    input logic                  pick_xdone,
    input logic [TICK_CNT_W-1:0] pick_stamp,
    input logic                  pick_epoch,
    input logic                  pick_counted,
    input logic [  DESC_D_W-1:0] pick_data,
    input logic [    XRES_W-1:0] pick_xres,
    input logic                  urgent_wait,

    input logic [            NF-1:0][   TAG_W-1:0] tags_used,
    input logic [            NF-1:0][        12:0] blocks_used,
    input logic [           TAG_W:0]               dtag_avail,
    input logic                                    blk_fits,
    input logic                                    blk_ready,
    input logic [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] blk_alloc,
    input logic [         TAG_W-1:0]               tag_alloc_tag,

    input logic                        int_ctx_valid,
    input logic           [ TAG_W-1:0] int_ctx_tag,
    input ebl_itag_dest_e              int_ctx_dest,
    input logic           [FUNC_W-1:0] int_ctx_func,
    input logic           [       6:0] int_ctx_addr,

    input logic              reject_arm,
    input logic [SLOT_W-1:0] reject_slot,
    input logic              fault_ack
);

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic                                              engine_free;
  logic                                              rd_pop;
  logic                                              rd_return;
  logic                                              rd_yield;
  logic           [        FUNC_W-1:0]               rd_func;
  logic           [            NF-1:0]               err_busy;
  logic                                              rsv_commit;
  logic           [               5:0]               rsv_tags;
  logic           [               6:0]               rsv_blocks;
  logic           [               3:0]               blk_alloc_num;
  logic                                              blk_alloc_go;
  logic                                              tag_alloc;
  logic           [        FUNC_W-1:0]               tag_alloc_func;
  logic           [               3:0]               tag_alloc_blocks;
  logic           [    TICK_CNT_W-1:0]               tag_alloc_stamp;
  logic                                              tag_alloc_epoch;
  logic                                              reject_room;
  logic                                              ctx_valid;
  logic           [         TAG_W-1:0]               ctx_tag;
  logic                                              ctx_internal;
  ebl_itag_dest_e                                    ctx_dest;
  logic           [        FUNC_W-1:0]               ctx_func;
  logic           [        SLOT_W-1:0]               ctx_slot;
  logic           [               4:0]               ctx_chunk;
  logic           [              11:0]               ctx_offset;
  logic           [               9:0]               ctx_bytes;
  logic           [               6:0]               ctx_addr;
  logic           [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] ctx_blocks;
  logic                                              arm_valid;
  logic           [        SLOT_W-1:0]               arm_slot;
  logic           [               5:0]               arm_chunks;
  logic                                              arm_error;
  logic                                              issue_push;
  logic           [         TAG_W-1:0]               issue_tag;
  logic           [        FUNC_W-1:0]               issue_func;
  logic           [         MRD_W-1:0]               issue_info;
  logic                                              fault_valid;
  logic           [        FUNC_W-1:0]               fault_func;
  logic           [       PASID_W-1:0]               fault_pasid;
  logic           [          VA_W-1:0]               fault_va;
  ebl_fault_e                                        fault_code;
  logic                                              fence_add;
  logic           [               5:0]               fence_add_count;
  logic                                              fence_dec;
  logic           [        FUNC_W-1:0]               fence_func;
  logic                                              fence_epoch;

  ebl_dma_rd #(
      .NF      (NF),
      .BLK_ID_W(BLK_ID_W),
      .DESC_D_W(DESC_D_W),
      .XRES_W  (XRES_W),
      .MRD_W   (MRD_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .bme             (bme),
      .quiesce         (quiesce),
      .mrrs            (mrrs),
      .tick_count      (tick_count),
      .tick_step       (tick_step),
      .tag_quota       (tag_quota),
      .blk_quota       (blk_quota),
      .pick_valid      (pick_valid),
      .pick_func       (pick_func),
      .pick_err        (pick_err),
      .pick_xdone      (pick_xdone),
      .pick_stamp      (pick_stamp),
      .pick_epoch      (pick_epoch),
      .pick_counted    (pick_counted),
      .pick_data       (pick_data),
      .pick_xres       (pick_xres),
      .engine_free     (engine_free),
      .rd_pop          (rd_pop),
      .rd_return       (rd_return),
      .rd_yield        (rd_yield),
      .urgent_wait     (urgent_wait),
      .rd_func         (rd_func),
      .err_busy        (err_busy),
      .tags_used       (tags_used),
      .blocks_used     (blocks_used),
      .dtag_avail      (dtag_avail),
      .rsv_commit      (rsv_commit),
      .rsv_tags        (rsv_tags),
      .rsv_blocks      (rsv_blocks),
      .blk_fits        (blk_fits),
      .blk_alloc_num   (blk_alloc_num),
      .blk_ready       (blk_ready),
      .blk_alloc_go    (blk_alloc_go),
      .blk_alloc       (blk_alloc),
      .tag_alloc       (tag_alloc),
      .tag_alloc_func  (tag_alloc_func),
      .tag_alloc_blocks(tag_alloc_blocks),
      .tag_alloc_stamp (tag_alloc_stamp),
      .tag_alloc_epoch (tag_alloc_epoch),
      .tag_alloc_tag   (tag_alloc_tag),
      .int_ctx_valid   (int_ctx_valid),
      .int_ctx_tag     (int_ctx_tag),
      .int_ctx_dest    (int_ctx_dest),
      .int_ctx_func    (int_ctx_func),
      .int_ctx_addr    (int_ctx_addr),
      .reject_arm      (reject_arm),
      .reject_slot     (reject_slot),
      .reject_room     (reject_room),
      .ctx_valid       (ctx_valid),
      .ctx_tag         (ctx_tag),
      .ctx_internal    (ctx_internal),
      .ctx_dest        (ctx_dest),
      .ctx_func        (ctx_func),
      .ctx_slot        (ctx_slot),
      .ctx_chunk       (ctx_chunk),
      .ctx_offset      (ctx_offset),
      .ctx_bytes       (ctx_bytes),
      .ctx_addr        (ctx_addr),
      .ctx_blocks      (ctx_blocks),
      .arm_valid       (arm_valid),
      .arm_slot        (arm_slot),
      .arm_chunks      (arm_chunks),
      .arm_error       (arm_error),
      .issue_push      (issue_push),
      .issue_tag       (issue_tag),
      .issue_func      (issue_func),
      .issue_info      (issue_info),
      .fault_valid     (fault_valid),
      .fault_ack       (fault_ack),
      .fault_func      (fault_func),
      .fault_pasid     (fault_pasid),
      .fault_va        (fault_va),
      .fault_code      (fault_code),
      .fence_add       (fence_add),
      .fence_add_count (fence_add_count),
      .fence_dec       (fence_dec),
      .fence_func      (fence_func),
      .fence_epoch     (fence_epoch)
  );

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
  // Witness read
  // ==========================================================================

  // The engine carries the slot without looking at it, so the witness is the
  // read picked with slot WITNESS_SLOT, and no other read in the engine has
  // it. It may be sent back and picked again until it is committed or
  // dropped.
  localparam logic [SLOT_W-1:0] WITNESS_SLOT = SLOT_W'('h5a);
  localparam int IQ_DEPTH = 3;
  localparam int CNT_W = 6;

  // burst layout of the splitter's queue
  typedef struct packed {
    logic [FUNC_W-1:0]     func;
    logic [SLOT_W-1:0]     slot;
    logic [TICK_CNT_W-1:0] stamp;
    logic                  epoch;
    logic [PFN_W-1:0]      pfn;
    logic                  ns;
    logic [3:0]            shift;
    logic [11:0]           start;
    logic [11:0]           last;
    logic [11:0]           first_last;
    logic [3:0]            first_blks;
    logic                  first_only;
  } burst_t;

  function automatic logic [CNT_W-1:0] chunks_of(input logic [3:0] shift, input logic [11:0] start,
                                                 input logic [11:0] last);
    return CNT_W'((last >> shift) - (start >> shift)) + 1'b1;
  endfunction

  function automatic logic [11:0] first_last_of(input logic [3:0] shift, input logic [11:0] start,
                                                input logic [11:0] last);
    logic [12:0] bound;
    bound = 13'((13'(start >> shift) + 13'd1) << shift);
    return (bound > {1'b0, last}) ? last : 12'(bound - 13'd1);
  endfunction

  // a burst as the head check lays it out: within its page, and its first
  // chunk cut at the first boundary of its chunk size
  function automatic logic shape_ok(input logic [3:0] shift, input logic [11:0] start,
                                    input logic [11:0] last, input logic [11:0] first_last,
                                    input logic first_only);
    return shift >= 4'd7 && shift <= 4'd9 && start <= last && last[6:0] == 7'h7f
        && first_last == first_last_of(shift, start, last) && first_only == (first_last == last);
  endfunction

  logic                  w_seen;
  logic                  w_committed;
  logic                  w_dropped;
  logic   [  FUNC_W-1:0] w_func;
  logic                  w_epoch;
  logic                  w_counted;
  logic   [   CNT_W-1:0] w_chunks;
  logic   [   CNT_W-1:0] w_allocs;
  logic   [   TAG_W-1:0] w_tag;

  logic                  w_pick;
  logic                  w_commit;
  logic                  w_drop;
  logic                  w_go;
  logic                  w_final;
  logic                  w_issue;

  logic   [IQ_DEPTH-1:0] iq_w;
  logic   [         1:0] fifo_count;
  burst_t [         1:0] fifo_entry;
  logic   [         1:0] fifo_w;
  burst_t                burst;

  always_comb begin
    for (int i = 0; i < IQ_DEPTH; i++) begin
      iq_w[i] = 32'(dut.iq_count) > i && dut.iq_live[i] && dut.iq[i].slot == WITNESS_SLOT;
    end
    fifo_count = dut.u_split.u_burst_fifo.count;
    for (int k = 0; k < 2; k++) begin
      fifo_entry[k] = burst_t'(dut.u_split.u_burst_fifo.entries[1'(dut.u_split.u_burst_fifo.rd_ptr
                                                                   + 1'(k))]);
      fifo_w[k] = 32'(fifo_count) > k && fifo_entry[k].slot == WITNESS_SLOT;
    end
    burst = fifo_entry[0];
  end

  assign w_pick   = pick_valid && pick_data[SLOT_W-1:0] == WITNESS_SLOT;
  assign w_commit = rsv_commit && dut.head.slot == WITNESS_SLOT;
  assign w_drop   = dut.to_err && dut.head.slot == WITNESS_SLOT;
  assign w_go     = dut.u_split.go && fifo_w[0];
  assign w_final  = w_go && dut.u_split.chunk_final;
  assign w_issue  = issue_push && dut.u_split.own_slot == WITNESS_SLOT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_seen      <= 1'b0;
      w_committed <= 1'b0;
      w_dropped   <= 1'b0;
      w_allocs    <= '0;
    end else begin
      if (w_pick) begin
        w_seen    <= 1'b1;
        w_func    <= pick_func;
        w_epoch   <= pick_epoch;
        w_counted <= pick_counted;
      end
      if (w_commit) begin
        w_committed <= 1'b1;
        w_chunks    <= dut.head.chunks;
      end
      if (w_drop) begin
        w_dropped <= 1'b1;
      end
      if (w_go) begin
        w_allocs <= w_allocs + 1'b1;
        w_tag    <= tag_alloc_tag;
      end
    end
  end

  // ==========================================================================
  // Contracts of the descriptor store
  // ==========================================================================

  // The store picks a read in the cycle after the engine had room, for a valid
  // function, and a read whose translation hit is counted. A read that the
  // front found good lies in one page. A descriptor keeps its function, epoch and
  // count while it waits in its queue.
  logic [VA_W-1:0] pick_va;
  logic [AXI_LEN_W-1:0] pick_len;

  assign pick_va  = pick_data[DESC_D_W-1-:VA_W];
  assign pick_len = pick_data[SLOT_W+:AXI_LEN_W];

  logic engine_free_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_free_q <= 1'b0;
    end else begin
      engine_free_q <= engine_free;
    end
  end

  always_comb begin
    if (rst_n && started) begin
      assume (!pick_valid || (engine_free_q && int'(pick_func) < NF));
      assume (!pick_valid || pick_err || 32'(pick_va[11:7]) + 32'(pick_len) < 32);
      assume (!pick_valid || !pick_xdone || pick_xres[3:0] != 4'(FLT_NONE) || pick_counted);
      assume (!w_pick || (iq_w == '0 && !w_committed && !w_dropped));
      assume (!(w_pick && w_seen) || (pick_func == w_func && pick_epoch == w_epoch
                                       && pick_counted == w_counted));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A read committed to the splitter is counted, and its count grows by its
  // chunks less one under the function and epoch it was picked with.
  witness_commit_count :
  assert property (@(posedge clk) !(rst_n && started && w_commit)
      || (w_seen && w_counted && fence_add && fence_func == w_func && fence_epoch == w_epoch
          && fence_add_count == dut.head.chunks - 1'b1));

  // a read dropped at the head check releases its own count, if it had one
  witness_drop_release :
  assert property (@(posedge clk) !(rst_n && started && w_drop)
      || (w_seen && fence_dec == w_counted && fence_func == w_func && fence_epoch == w_epoch));

  // every tag of the read carries its function and epoch, and it takes
  // exactly one tag for each chunk counted
  witness_tag_epoch :
  assert property (@(posedge clk) !(rst_n && started && w_go)
      || (w_committed && tag_alloc && tag_alloc_func == w_func && tag_alloc_epoch == w_epoch
          && w_allocs < w_chunks));

  witness_tag_count :
  assert property (@(posedge clk) !(rst_n && started && w_final) || (w_allocs + 1'b1 == w_chunks));

  // each read sent to the issue lists carries the tag it was given and its
  // function
  witness_issue :
  assert property (@(posedge clk) !(rst_n && started && w_issue)
      || (w_committed && w_allocs != '0 && issue_tag == w_tag && issue_func == w_func));

  // ==========================================================================
  // Helper invariants
  // ==========================================================================

  logic h_iq;
  logic h_fifo;
  logic h_walk;

  always_comb begin
    h_iq = (iq_w & (iq_w - 1'b1)) == '0 && (iq_w == '0 || (w_seen && !w_committed && !w_dropped));
    for (int i = 0; i < IQ_DEPTH; i++) begin
      if (iq_w[i]) begin
        if (dut.iq[i].func != w_func || dut.iq[i].epoch != w_epoch
            || dut.iq[i].counted != w_counted) begin
          h_iq = 1'b0;
        end
      end
      if (32'(dut.iq_count) > i && dut.iq_live[i] && !dut.iq[i].err) begin
        if (!shape_ok(
                dut.iq[i].shift,
                dut.iq[i].va[11:0],
                dut.iq[i].last,
                dut.iq[i].first_last,
                dut.iq[i].first_only
            ) || dut.iq[i].chunks != chunks_of(
                dut.iq[i].shift, dut.iq[i].va[11:0], dut.iq[i].last
            ) || int'(dut.iq[i].func) >= NF ||
                (!dut.iq[i].counted && dut.iq[i].xdone && dut.iq[i].fault == FLT_NONE)) begin
          h_iq = 1'b0;
        end
      end
    end
    if (int'(dut.iq_count) > IQ_DEPTH) begin
      h_iq = 1'b0;
    end

    h_fifo = !(fifo_w[0] && fifo_w[1]) && int'(fifo_count) <= 2
        && dut.u_split.u_burst_fifo.wr_ptr == 1'(dut.u_split.u_burst_fifo.rd_ptr + 1'(fifo_count));
    for (int k = 0; k < 2; k++) begin
      if (32'(fifo_count) > k && !shape_ok(
              fifo_entry[k].shift,
              fifo_entry[k].start,
              fifo_entry[k].last,
              fifo_entry[k].first_last,
              fifo_entry[k].first_only
          )) begin
        h_fifo = 1'b0;
      end
      if (fifo_w[k] && (!w_committed || fifo_entry[k].func != w_func
                        || fifo_entry[k].epoch != w_epoch
                        || chunks_of(
              fifo_entry[k].shift, fifo_entry[k].start, fifo_entry[k].last
          ) != w_chunks)) begin
        h_fifo = 1'b0;
      end
    end
    if (fifo_w[1] && w_allocs != '0) begin
      h_fifo = 1'b0;
    end
    if (w_committed && fifo_w == '0 && w_allocs != w_chunks) begin
      h_fifo = 1'b0;
    end
    if (!w_committed && w_allocs != '0) begin
      h_fifo = 1'b0;
    end
  end

  // the chunk walk of the burst at the head of the queue
  logic [11:0] walk_mask;
  logic [11:0] walk_start;
  logic [ 4:0] walk_index;

  assign walk_mask  = 12'((13'd1 << burst.shift) - 13'd1);
  assign walk_index = dut.u_split.walk_index;
  assign walk_start = 12'((32'(burst.start >> burst.shift) + 32'(walk_index)) << burst.shift);

  always_comb begin
    h_walk = 1'b1;
    if (fifo_count != '0 && dut.u_split.later) begin
      if (dut.u_split.walk_start != walk_start || walk_index == '0
          || dut.u_split.walk_only != ((walk_start | walk_mask) >= burst.last)
          || dut.u_split.walk_last != (dut.u_split.walk_only ? burst.last : (walk_start | walk_mask))
          || CNT_W'(walk_index) >= chunks_of(
              burst.shift, burst.start, burst.last
          )) begin
        h_walk = 1'b0;
      end
    end
    if (fifo_w[0] && CNT_W'(dut.u_split.later ? walk_index : 5'd0) != w_allocs) begin
      h_walk = 1'b0;
    end
    if (fifo_count == '0 && dut.u_split.later) begin
      h_walk = 1'b0;
    end
  end

  h_queue :
  assert property (@(posedge clk) !(rst_n && started) || h_iq);
  h_bursts :
  assert property (@(posedge clk) !(rst_n && started) || h_fifo);
  h_chunk_walk :
  assert property (@(posedge clk) !(rst_n && started) || h_walk);

  // the context register holds the witness's last tag until it is sent
  h_context :
  assert property (@(posedge clk) !(rst_n && started && dut.u_split.own_valid
      && dut.u_split.own_slot == WITNESS_SLOT)
      || (w_committed && w_allocs != '0 && dut.u_split.own_tag == w_tag
          && dut.u_split.own_func == w_func));

  h_witness :
  assert property (@(posedge clk) !(rst_n && started)
      || ((!w_committed || w_seen) && (!w_dropped || w_seen) && !(w_committed && w_dropped)
          && (!w_seen || int'(w_func) < NF)));

  // ==========================================================================
  // Cover
  // ==========================================================================

  // reached: the witness's second chunk takes its tag
  witness_second_tag :
  cover property (@(posedge clk) rst_n && started && w_final && w_allocs == 6'd1);

  // reached: a pick into the last free entry of the head queue
  queue_filled :
  cover property (@(posedge clk) rst_n && started && dut.iq_count == 2'd2 && dut.in_push
      && !dut.iq_pop);

endmodule
