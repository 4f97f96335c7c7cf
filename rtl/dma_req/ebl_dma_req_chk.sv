// ============================================================================
// ebl_dma_req_chk.sv : assertions for the DMA requester
// ============================================================================

module ebl_dma_req_chk
  import ebl_pkg::*;
#(
    parameter int NF       = 33,
    parameter int NUM_TAGS = 512,
    parameter int BLK_ID_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic reset_quar,

    // AXI address and response channels
    input logic                arready,
    input logic                awready,
    input logic                bvalid,
    input logic                bready,
    input logic [DMA_ID_W-1:0] bid,
    input logic [         1:0] bresp,

    // descriptors and lines
    input logic               desc_alloc,
    input logic               desc_in_use,
    input logic [NF-1:0][8:0] desc_used,
    input logic               line_take,
    input logic               line_found,
    input logic [   8:0]      wline_rsv_total,

    // tags
    input logic                tag_alloc,
    input logic                tag_alloc_found,
    input logic                tag_alloc_free,
    input logic                int_take,
    input logic                int_tag_free,
    input logic                rsv_commit,
    input logic [TAG_W:0]      dtag_avail,
    input logic [    5:0]      rsv_tags,
    input logic                retire_valid,
    input logic                retire_free,
    input logic                alloc_in_lane,
    input logic                int_in_lane,
    input logic [ NF-1:0][3:0] int_used,

    // blocks
    input logic                                    blk_alloc_go,
    input logic                                    blk_alloc_ready,
    input logic [               3:0]               blk_alloc_num,
    input logic [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] blk_alloc,
    input logic [          SEGS-1:0]               free_valid,
    input logic [          SEGS-1:0][BLK_ID_W-1:0] free_block,
    input logic [               7:0][BLK_ID_W-3:0] list_count,
    input logic [               7:0][BLK_ID_W-3:0] fresh_row,
    input logic [               7:0]               list_head_valid,
    input logic [               7:0][BLK_ID_W-3:0] blk_avail,
    input logic                                    blk_fits,

    // read engine
    input logic                  rd_pick_valid,
    input logic [      1:0]      rd_iq_count,
    input logic                  rd_iq_pop,
    input logic                  rd_to_err,
    input logic                  rd_return,
    input logic                  rd_yield,
    input logic                  rd_burst_push,
    input logic                  rd_burst_full,
    input logic                  rd_int_ctx,
    input logic                  rd_own_valid,
    input logic [TAG_W-1:0]      rd_own_tag,
    input logic                  rd_good_arm,
    input logic [   NF-1:0][2:0] rd_ahead,
    input logic [   NF-1:0][8:0] rd_queued,

    // transmit sources
    input logic [    NF-1:0] rd_rdy,
    input logic              rd_gnt,
    input logic [FUNC_W-1:0] rd_gnt_func,
    input logic              rd_req_valid,
    input logic              rd_req_ready,
    input logic [ TAG_W-1:0] rd_req_tag,
    input logic [    NF-1:0] wr_rdy,
    input logic              wr_gnt,
    input logic [FUNC_W-1:0] wr_gnt_func,
    input logic              wr_req_valid,
    input logic              wr_req_ready,
    input logic [  PA_W-1:0] wr_req_addr,

    // queues
    input logic       rd_req_push,
    input logic       rd_req_fifo_full,
    input logic       wr_req_push,
    input logic       wr_req_fifo_full,
    input logic       job_fifo_full,
    input logic       job_push,
    input logic [8:0] bq_count,
    input logic       wq_full,
    input logic       wq_push,

    // translation
    input logic                          cancel_valid,
    input logic [       1:0]             rsp_valid,
    input logic [       1:0][DESC_W-1:0] rsp_desc,
    input logic [DESC_W-1:0]             cancel_desc
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // AXI ports
  // ==========================================================================

  // no address is taken until the reset quarantine of every tag is over
  a_ar_quarantine :
  assert property (reset_quar |-> !arready);
  a_aw_quarantine :
  assert property (reset_quar |-> !awready);

  a_b_stable :
  assert property (bvalid && !bready |=> bvalid && $stable(bid) && $stable(bresp));

  // ==========================================================================
  // Descriptors and write lines
  // ==========================================================================

  a_desc_free :
  assert property (desc_alloc |-> !desc_in_use);
  a_line_found :
  assert property (line_take |-> line_found);
  a_line_total :
  assert property (wline_rsv_total <= 9'(WLINES));

  for (genvar f = 0; f < NF; f++) begin : g_func
    a_desc_quota :
    assert property (desc_used[f] <= 9'(DESC_NUM));
    a_rd_gnt_rdy :
    assert property (rd_gnt && rd_gnt_func == FUNC_W'(f) |-> rd_rdy[f]);
    a_wr_gnt_rdy :
    assert property (wr_gnt && wr_gnt_func == FUNC_W'(f) |-> wr_rdy[f]);
  end

  // ==========================================================================
  // Tags
  // ==========================================================================

  // a tag is never allocated twice
  a_tag_found :
  assert property (tag_alloc |-> tag_alloc_found && tag_alloc_free);
  a_int_free :
  assert property (int_take |-> int_tag_free);
  a_tag_count :
  assert property (rsv_commit |-> dtag_avail >= (TAG_W + 1)'(rsv_tags));
  a_tag_avail :
  assert property (dtag_avail <= (TAG_W + 1)'(NUM_TAGS));
  a_retire_live :
  assert property (retire_valid |-> !retire_free);

  // a tag is never handed out while a retire for it is still on its way
  a_alloc_lane :
  assert property (tag_alloc |-> !alloc_in_lane);
  a_int_lane :
  assert property (int_take |-> !int_in_lane);

  // internal tags of a function never exceed the cap
  for (genvar f = 0; f < NF; f++) begin : g_int_cap
    a_int_cap :
    assert property (int_used[f] <= 4'(INT_TAG_CAP));
  end

  // ==========================================================================
  // Blocks
  // ==========================================================================

  // a block is handed out only when free and freed exactly once
  localparam int BLK_NUM = 1 << BLK_ID_W;
  localparam int BANK_BLKS = BLK_NUM / 8;

  // A shadow map of the free blocks: every block starts free, leaves its
  // list when allocated and joins it again when freed.
  logic [BLK_NUM-1:0] shadow_free;
  logic [SEGS-1:0]    free_was_free;
  logic [CHUNK_MAX_BLKS-1:0] alloc_was_free;

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      free_was_free[s] = shadow_free[free_block[s]];
    end
    for (int l = 0; l < CHUNK_MAX_BLKS; l++) begin
      alloc_was_free[l] = (l >= int'(u_rd_path.blk_alloc_num)) || shadow_free[blk_alloc[l]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_free <= '1;
    end else begin
      if (u_rd_path.blk_alloc_go) begin
        for (int l = 0; l < CHUNK_MAX_BLKS; l++) begin
          if (l < int'(u_rd_path.blk_alloc_num)) begin
            shadow_free[blk_alloc[l]] <= 1'b0;
          end
        end
      end
      for (int s = 0; s < SEGS; s++) begin
        if (free_valid[s]) begin
          shadow_free[free_block[s]] <= 1'b1;
        end
      end
    end
  end

  a_blk_alloc_ready :
  assert property (blk_alloc_go |-> blk_alloc_ready && blk_alloc_num <= 4'd8);
  a_blk_alloc_free :
  assert property (blk_alloc_go |-> &alloc_was_free);
  for (genvar s = 0; s < SEGS; s++) begin : g_free
    // a block is never on two free lists, nor twice on one
    a_blk_free_once :
    assert property (free_valid[s] |-> !free_was_free[s]);
  end
  a_blk_free_banks :
  assert property (&free_valid |-> free_block[0][2:0] != free_block[1][2:0]);
  a_blk_commit_fits :
  assert property (rsv_commit |-> blk_fits);

  for (genvar b = 0; b < 8; b++) begin : g_bank
    logic [BLK_ID_W-2:0] bank_free;
    assign bank_free = (BLK_ID_W-1)'(BANK_BLKS) - (BLK_ID_W-1)'(fresh_row[b])
                     + (BLK_ID_W-1)'(list_count[b]) + (BLK_ID_W-1)'(list_head_valid[b]);

    // the list never overflows, and the reservation never exceeds the pool
    a_list_bound :
    assert property (32'(list_count[b]) + 32'(list_head_valid[b]) <= BANK_BLKS);
    a_rsv_in_pool :
    assert property ((BLK_ID_W - 1)'(blk_avail[b]) <= bank_free);
  end

  // Reserved blocks, as proved in dv/formal/ebl_blocks_formal.sv. Chunks take
  // their blocks from the reservations in order, and a chunk covered by them
  // finds a head, or a refill under way, in every bank it takes.
  int blk_rsv_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blk_rsv_left <= 0;
    end else begin
      blk_rsv_left <= blk_rsv_left + (rsv_commit ? int'(u_rd_path.u_blk.rsv_count) : 0) -
          (blk_alloc_go ? int'(blk_alloc_num) : 0);
    end
  end

  a_blk_rsv_cover :
  assert property (blk_alloc_go |-> int'(blk_alloc_num) <= blk_rsv_left)
  else $error("chunk of %0d blocks beyond the %0d reserved", blk_alloc_num, blk_rsv_left);

  for (genvar b = 0; b < 8; b++) begin : g_rsv_bank
    a_blk_rsv_there :
    assert property (blk_alloc_num != '0 && int'(blk_alloc_num) <= blk_rsv_left &&
                     u_rd_path.u_blk.take[b] |->
                     u_rd_path.u_blk.head_ok[b] || list_count[b] != '0)
    else $error("reserved block of bank %0d missing", b);
  end

  // ==========================================================================
  // Read engine
  // ==========================================================================

  // a pick always finds room, and a head resolves one way only
  a_rd_pick_room :
  assert property (rd_pick_valid |-> rd_iq_count < 2'd3 || rd_iq_pop);
  a_rd_resolve :
  assert property ($onehot0({rsv_commit, rd_to_err, rd_return, rd_yield}));
  a_rd_burst_room :
  assert property (rd_burst_push |-> !rd_burst_full);

  // an own context waits under an internal one and does not change
  a_rd_ctx_held :
  assert property (rd_own_valid && rd_int_ctx |=> rd_own_valid && $stable(rd_own_tag));
  a_rd_arm_sent :
  assert property (rd_good_arm |-> rd_own_valid && !rd_int_ctx);

  for (genvar f = 0; f < NF; f++) begin : g_ahead
    a_rd_ahead :
    assert property (32'(rd_ahead[f]) <= 4 && 9'(rd_ahead[f]) <= rd_queued[f]);
  end

  // ==========================================================================
  // Transmit sources and queues
  // ==========================================================================

  a_wr_gnt_gap :
  assert property (wr_gnt |=> !wr_gnt);
  a_rd_req_stable :
  assert property (rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(rd_req_tag));
  a_wr_req_stable :
  assert property (wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(wr_req_addr));
  a_rd_tag_dma :
  assert property (rd_req_valid |-> int'(rd_req_tag) < NUM_TAGS);

  a_rd_fifo :
  assert property (rd_req_push |-> !rd_req_fifo_full);
  a_wr_fifo :
  assert property (wr_req_push |-> !wr_req_fifo_full);
  a_job_fifo :
  assert property (job_push |-> !job_fifo_full);
  a_wq_fifo :
  assert property (wq_push |-> !wq_full);
  a_bq_count :
  assert property (bq_count <= 9'(WR_SLOTS));

  // ==========================================================================
  // Translation
  // ==========================================================================

  // a cancelled descriptor gets no result from the next cycle on
  for (genvar k = 0; k < 2; k++) begin : g_lane
    a_cancel_quiet :
    assert property (cancel_valid ##1 rsp_valid[k] |-> rsp_desc[k] != $past(cancel_desc));
  end

  // ==========================================================================
  // Epoch fence, as proved in dv/formal/ebl_fence_formal.sv
  // ==========================================================================

  localparam int DTAG_W = $clog2(NUM_TAGS);

  // Releases of a cycle never exceed the requests counted under their
  // epoch, and a function with a request in flight under the non-current
  // epoch never looks idle.
  for (genvar f = 0; f < NF; f++) begin : g_fence
    for (genvar e = 0; e < 2; e++) begin : g_epoch
      int releases;

      always_comb begin
        releases = 0;
        for (int k = 0; k < $bits(u_fence.dec_valid); k++) begin
          if (u_fence.dec_valid[k] && u_fence.dec_func[k] == FUNC_W'(f)
              && u_fence.dec_epoch[k] == 1'(e)) begin
            releases++;
          end
        end
      end

      a_fence_no_underflow :
      assert property (releases <= int'(u_fence.count[f][e]));
    end

    a_fence_noncur_held :
    assert property (u_fence.count[f][!u_fence.epoch[f]] != '0 |-> !u_fence.noncur_idle[f]);

    // No TLP leaves while the count of the epoch of its translation is zero.
    // A memory write leaves when the controller takes its header, a memory
    // read when its tag is issued.
    for (genvar s = 0; s < SEGS; s++) begin : g_seg
      a_fence_write_held :
      assert property (u_axi.u_wr_path.u_wr.done[s] && u_axi.u_wr_path.u_wr.done_ck[s].func == FUNC_W'(f)
          |-> u_fence.count[f][u_axi.u_wr_path.u_wr.done_ck[s].epoch] != '0);

      a_fence_read_held :
      assert property (u_tags.issue_valid[s] && int'(u_tags.issue_tag[s]) < NUM_TAGS
          && u_tags.owner[u_tags.issue_tag[s][DTAG_W-1:0]] == FUNC_W'(f)
          |-> u_fence.count[f][u_tags.epoch[u_tags.issue_tag[s][DTAG_W-1:0]]] != '0);
    end

    // The descriptor queue takes a write head while the engine is idle for
    // its function, and the engine sees the pick one cycle later. A faulting
    // pick of another function in between can bring the fault queue to its
    // room limit, so idle is judged in the cycle of the take. The queue keeps
    // a spare entry for that pick. The write fence proof assumes the same.
    a_wr_pick_idle :
    assert property (u_axi.u_wr_path.u_wr.pick_valid && u_axi.u_wr_path.u_wr.pick_func == FUNC_W'(f) |-> $past(
        u_axi.u_wr_path.u_wr.wr_idle[f]
    ));
  end

  a_wr_fault_room :
  assert property (u_axi.u_wr_path.u_wr.fault_push |-> u_axi.u_wr_path.u_wr.fault_count < 3'd4);

  // A write whose translation hit is counted, and the controller takes the
  // memory writes of a function in the order they were requested, lane 0
  // first. Both are assumed by the proof of the write release.
  a_wr_pick_counted :
  assert property (u_axi.u_wr_path.u_wr.pick_valid && u_axi.u_wr_path.u_wr.pick_xdone
      && u_axi.u_wr_path.u_wr.x_fault == FLT_NONE |-> u_axi.u_wr_path.u_wr.pick_counted);

  // A read whose translation hit is counted, and one without an error lies in
  // one page, as assumed by dv/formal/ebl_xfence_rd_formal.sv.
  a_rd_pick_counted :
  assert property (u_rd_path.u_rd.pick_valid && u_rd_path.u_rd.pick_xdone
      && u_rd_path.u_rd.in_head.fault == FLT_NONE |-> u_rd_path.u_rd.pick_counted);
  a_rd_pick_free :
  assert property (rd_pick_valid |-> $past(u_desc.rd_engine_free));
  a_rd_pick_page :
  assert property (u_rd_path.u_rd.pick_valid && !u_rd_path.u_rd.pick_err
      |-> 32'(u_rd_path.u_rd.in_head.va[11:7]) + 32'(u_rd_path.u_rd.in_len) < 32);

  // Read counts, as proved in dv/formal/ebl_xfence_rd_formal.sv. A
  // committed read is counted, and each of its chunks takes one tag with the
  // read's function and epoch.
  localparam int RD_BURSTS = 2;

  logic [RD_BURSTS-1:0][FUNC_W-1:0] rd_burst_func;
  logic [RD_BURSTS-1:0]             rd_burst_epoch;
  logic [RD_BURSTS-1:0][       5:0] rd_burst_chunks;
  logic [          1:0]             rd_burst_count;
  logic [          5:0]             rd_burst_tags;
  logic                             rd_go;
  logic                             rd_go_final;

  assign rd_go       = u_rd_path.u_rd.u_split.go;
  assign rd_go_final = rd_go && u_rd_path.u_rd.u_split.chunk_final;

  a_fence_read_commit :
  assert property (rsv_commit |-> u_rd_path.u_rd.fence_add);
  a_fence_read_drop :
  assert property (u_rd_path.u_rd.to_err |-> (u_rd_path.u_rd.fence_dec == u_rd_path.u_rd.head.counted)
      && (!u_rd_path.u_rd.head.counted || (u_rd_path.u_rd.fence_epoch == u_rd_path.u_rd.head.epoch)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_burst_count <= '0;
      rd_burst_tags  <= '0;
    end else begin
      logic [1:0] kept;
      kept = rd_burst_count - 2'(rd_go_final && rd_burst_count != '0);
      if (rd_go_final) begin
        rd_burst_tags <= '0;
        rd_burst_func[0] <= rd_burst_func[1];
        rd_burst_epoch[0] <= rd_burst_epoch[1];
        rd_burst_chunks[0] <= rd_burst_chunks[1];
      end else if (rd_go) begin
        rd_burst_tags <= rd_burst_tags + 1'b1;
      end
      if (rsv_commit && int'(kept) < RD_BURSTS) begin
        rd_burst_func[kept[0]]   <= u_rd_path.u_rd.head.func;
        rd_burst_epoch[kept[0]]  <= u_rd_path.u_rd.head.epoch;
        rd_burst_chunks[kept[0]] <= u_rd_path.u_rd.head.chunks;
      end
      rd_burst_count <= kept + 2'(rsv_commit);
    end
  end

  a_fence_read_tags :
  assert property (rd_go |-> rd_burst_count != '0 && u_tags.alloc_func == rd_burst_func[0]
      && u_tags.alloc_epoch == rd_burst_epoch[0] && rd_burst_tags < rd_burst_chunks[0]);
  a_fence_read_tag_count :
  assert property (rd_go_final |-> rd_burst_tags + 1'b1 == rd_burst_chunks[0]);

  // Read tags, as proved in dv/formal/ebl_xfence_rdt_formal.sv. The count of a
  // read tag is released once, in the cycle after the buffer gives the tag
  // back, under the function and epoch the tag was allocated with.
  logic [NUM_TAGS-1:0]             rd_tag_out;
  logic [NUM_TAGS-1:0][FUNC_W-1:0] rd_tag_func;
  logic [NUM_TAGS-1:0]             rd_tag_epoch;
  logic [    SEGS-1:0]             rd_tag_due;
  logic [    SEGS-1:0][FUNC_W-1:0] rd_tag_due_func;
  logic [    SEGS-1:0]             rd_tag_due_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_tag_out <= '0;
      rd_tag_due <= '0;
    end else begin
      for (int s = 0; s < SEGS; s++) begin
        rd_tag_due[s] <= u_tags.release_valid[s] && int'(u_tags.release_tag[s]) < NUM_TAGS
            && rd_tag_out[u_tags.release_tag[s][DTAG_W-1:0]];
        if (u_tags.release_valid[s] && int'(u_tags.release_tag[s]) < NUM_TAGS) begin
          rd_tag_out[u_tags.release_tag[s][DTAG_W-1:0]] <= 1'b0;
        end
      end
      if (u_tags.alloc_valid) begin
        rd_tag_out[u_tags.alloc_tag[DTAG_W-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u_tags.alloc_valid) begin
      rd_tag_func[u_tags.alloc_tag[DTAG_W-1:0]]  <= u_tags.alloc_func;
      rd_tag_epoch[u_tags.alloc_tag[DTAG_W-1:0]] <= u_tags.alloc_epoch;
    end
    for (int s = 0; s < SEGS; s++) begin
      rd_tag_due_func[s]  <= rd_tag_func[u_tags.release_tag[s][DTAG_W-1:0]];
      rd_tag_due_epoch[s] <= rd_tag_epoch[u_tags.release_tag[s][DTAG_W-1:0]];
    end
  end

  a_fence_read_issue :
  assert property (u_rd_path.issue_push |-> int'(u_rd_path.issue_tag) < NUM_TAGS
      && rd_tag_out[u_rd_path.issue_tag[DTAG_W-1:0]]
      && u_rd_path.issue_func == rd_tag_func[u_rd_path.issue_tag[DTAG_W-1:0]]);

  for (genvar s = 0; s < SEGS; s++) begin : g_rd_tag
    a_fence_read_release :
    assert property (u_tags.fence_dec[s] == rd_tag_due[s]);
    a_fence_read_release_epoch :
    assert property (rd_tag_due[s] |-> u_tags.fence_func[s] == rd_tag_due_func[s]
        && u_tags.fence_epoch[s] == rd_tag_due_epoch[s]);
  end

  // A read tag is on its issue list from allocation until its memory read
  // leaves or is dropped. No memory read leaves once its tag was retired, and
  // no count is released while the tag is still listed.
  logic [NUM_TAGS-1:0] rd_tag_listed;
  logic [NUM_TAGS-1:0] rd_tag_retired;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_tag_listed  <= '0;
      rd_tag_retired <= '0;
    end else begin
      if (u_tags.sent_valid && int'(u_tags.sent_tag) < NUM_TAGS) begin
        rd_tag_listed[u_tags.sent_tag[DTAG_W-1:0]] <= 1'b0;
      end
      if (u_tags.flush_valid && int'(u_tags.flush_tag) < NUM_TAGS) begin
        rd_tag_listed[u_tags.flush_tag[DTAG_W-1:0]] <= 1'b0;
      end
      if (u_tags.retire_valid && int'(u_tags.retire_tag) < NUM_TAGS) begin
        rd_tag_retired[u_tags.retire_tag[DTAG_W-1:0]] <= 1'b1;
      end
      if (u_tags.alloc_valid) begin
        rd_tag_listed[u_tags.alloc_tag[DTAG_W-1:0]]  <= 1'b1;
        rd_tag_retired[u_tags.alloc_tag[DTAG_W-1:0]] <= 1'b0;
      end
    end
  end

  a_fence_read_sent_live :
  assert property (u_tags.sent_valid |-> int'(u_tags.sent_tag) < NUM_TAGS
      && rd_tag_out[u_tags.sent_tag[DTAG_W-1:0]] && rd_tag_listed[u_tags.sent_tag[DTAG_W-1:0]]
      && !rd_tag_retired[u_tags.sent_tag[DTAG_W-1:0]]
      && !(u_tags.retire_valid && u_tags.retire_tag == u_tags.sent_tag));

  for (genvar s = 0; s < SEGS; s++) begin : g_rd_listed
    a_fence_read_release_unlisted :
    assert property (u_tags.release_valid[s] && int'(u_tags.release_tag[s]) < NUM_TAGS
        |-> !rd_tag_listed[u_tags.release_tag[s][DTAG_W-1:0]]);
  end

  // Descriptor hand-off, as proved in dv/formal/ebl_xfence_desc_formal.sv. A
  // result is the TLB answer of its lane, once for each acceptance, and a hit
  // is counted for the descriptor's function unless an engine holds the
  // descriptor untranslated. A lookup is sent for its descriptor's function,
  // and a hit answered on lane 0 is still in the last lookup stage, so its
  // function is held busy until the count has taken it. A picked head
  // carries the function, error and count of its descriptor, and a
  // translated head the answer.
  localparam int XRES_W = PFN_W + 1 + $bits(ebl_fault_e);

  logic [DESC_NUM-1:0][FUNC_W-1:0] desc_func;
  logic [DESC_NUM-1:0]             desc_err;
  logic [DESC_NUM-1:0]             desc_result;
  logic [DESC_NUM-1:0]             desc_hit;
  logic [DESC_NUM-1:0][XRES_W-1:0] desc_xres;
  logic [DESC_NUM-1:0]             desc_count;
  logic [DESC_NUM-1:0]             desc_count_epoch;
  logic [DESC_NUM-1:0]             desc_raw;
  logic                            pick_due;
  logic [  DESC_W-1:0]             pick_due_desc;
  logic                            pick_raw;
  logic [         1:0]             raw_hit;
  logic [         2:1]             look_due;
  logic [         2:1][FUNC_W-1:0] look_due_func;

  assign pick_raw = pick_due && !u_desc.pick_xdone;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      raw_hit[k] = desc_raw[u_desc.res_desc[k]]
                || (pick_raw && pick_due_desc == u_desc.res_desc[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_result <= '0;
      desc_count  <= '0;
      desc_raw    <= '0;
    end else begin
      if (u_desc.acc_valid) begin
        desc_result[u_desc.acc_desc] <= 1'b0;
        desc_count[u_desc.acc_desc]  <= 1'b0;
        desc_raw[u_desc.acc_desc]    <= 1'b0;
      end
      for (int k = 0; k < 2; k++) begin
        if (u_desc.res_valid[k]) begin
          desc_result[u_desc.res_desc[k]] <= 1'b1;
        end
        if (u_desc.fence_inc[k]) begin
          desc_count[u_desc.res_desc[k]] <= 1'b1;
        end
      end
      if (pick_raw) begin
        desc_raw[pick_due_desc] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u_desc.acc_valid) begin
      desc_func[u_desc.acc_desc] <= u_desc.acc_func;
      desc_err[u_desc.acc_desc]  <= u_desc.acc_err;
    end
    for (int k = 0; k < 2; k++) begin
      if (u_desc.res_valid[k]) begin
        desc_hit[u_desc.res_desc[k]]  <= u_desc.res_hit[k];
        desc_xres[u_desc.res_desc[k]] <= u_desc.res_data[k];
      end
      if (u_desc.fence_inc[k]) begin
        desc_count_epoch[u_desc.res_desc[k]] <= u_desc.res_epoch[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_due <= 1'b0;
      look_due <= '0;
    end else begin
      pick_due <= u_desc.take_rd || u_desc.take_wr;
      look_due <= {look_due[1], u_xsched.req_valid};
    end
  end

  always_ff @(posedge clk) begin
    pick_due_desc <= u_desc.sel_desc;
    look_due_func <= {look_due_func[1], u_xsched.req_func};
  end

  for (genvar k = 0; k < 2; k++) begin : g_result
    a_fence_result_once :
    assert property (u_desc.res_valid[k] |-> rsp_valid[k] && rsp_desc[k] == u_desc.res_desc[k]
        && u_desc.res_epoch[k] == u_xsched.rsp_epoch[k] && !desc_result[u_desc.res_desc[k]]);

    a_fence_hit_counted :
    assert property (u_desc.fence_inc[k]
        == (u_desc.res_valid[k] && u_desc.res_hit[k] && !raw_hit[k])
        && (!u_desc.fence_inc[k] || u_desc.fence_inc_func[k] == desc_func[u_desc.res_desc[k]]));
  end

  a_fence_result_lanes :
  assert property (u_desc.res_valid == 2'b11 |-> u_desc.res_desc[0] != u_desc.res_desc[1]);

  a_fence_look_stages :
  assert property (u_xsched.look_valid == {look_due, u_xsched.req_valid}
      && (!u_xsched.req_valid || u_xsched.look_func[0] == desc_func[u_xsched.req_desc])
      && (!look_due[1] || u_xsched.look_func[1] == look_due_func[1])
      && (!look_due[2] || u_xsched.look_func[2] == look_due_func[2]));

  a_fence_look_busy :
  assert property (u_desc.fence_inc[0] |-> u_xsched.look_valid[2]
      && u_xsched.look_func[2] == u_desc.fence_inc_func[0]);

  a_fence_pick_epoch :
  assert property (pick_due |-> u_desc.pick_func == desc_func[pick_due_desc]
      && u_desc.pick_err == desc_err[pick_due_desc]
      && u_desc.pick_counted == desc_count[pick_due_desc]
      && (!u_desc.pick_counted || u_desc.pick_epoch == desc_count_epoch[pick_due_desc])
      && (!u_desc.pick_xdone || (desc_result[pick_due_desc]
                                 && u_desc.pick_counted == desc_hit[pick_due_desc]
                                 && u_desc.pick_xres == desc_xres[pick_due_desc])));

  // A descriptor taken by the front is accepted in the next cycle, and the
  // read engine ends one head a cycle, of a function it holds a head of.
  // Both are assumed by the proof of the descriptor hand-off.
  localparam int FENCE_FIDX_W = (NF > 1) ? $clog2(NF) : 1;

  logic [NF-1:0][2:0] rd_held;
  logic [NF-1:0]      rd_kill_prev;
  logic [NF-1:0]      rd_arriving;
  logic               rd_ending;

  assign rd_ending = u_desc.rd_pop || u_desc.rd_return || u_desc.rd_yield;

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      rd_arriving[f] = u_desc.rd_pick_valid && u_desc.pick_func == FUNC_W'(f) && !rd_kill_prev[f];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_held      <= '0;
      rd_kill_prev <= '0;
    end else begin
      for (int f = 0; f < NF; f++) begin
        logic kill;
        kill = (u_desc.rd_return || u_desc.rd_yield) && u_desc.rd_done_func == FUNC_W'(f);
        rd_kill_prev[f] <= kill;
        if (kill) begin
          rd_held[f] <= '0;
        end else begin
          rd_held[f] <= rd_held[f] + 3'(rd_arriving[f])
                      - 3'(u_desc.rd_pop && u_desc.rd_done_func == FUNC_W'(f));
        end
      end
    end
  end

  logic              acc_due;
  logic [DESC_W-1:0] acc_due_desc;
  logic [FUNC_W-1:0] acc_due_func;
  logic              rd_end_one;

  assign rd_end_one = $onehot0({u_desc.rd_pop, u_desc.rd_return, u_desc.rd_yield});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_due <= 1'b0;
    end else begin
      acc_due <= u_desc.desc_alloc;
    end
  end

  always_ff @(posedge clk) begin
    acc_due_desc <= u_desc.desc_index;
    acc_due_func <= u_desc.desc_alloc_func;
  end

  a_front_accept :
  assert property (u_desc.acc_valid == acc_due
      && (!acc_due || (u_desc.acc_desc == acc_due_desc && u_desc.acc_func == acc_due_func)));

  a_rd_end_held :
  assert property (rd_ending |-> rd_end_one && int'(u_desc.rd_done_func) < NF
      && rd_held[FENCE_FIDX_W'(u_desc.rd_done_func)] != '0);

  typedef logic [COOKIE_W-1:0] cookie_queue_t[$];

  cookie_queue_t wr_sent[NF];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < NF; f++) begin
        wr_sent[f].delete();
      end
    end else begin
      for (int s = 0; s < SEGS; s++) begin
        if (u_axi.u_wr_path.u_wr.done[s]) begin
          int f;
          f = int'(u_axi.u_wr_path.u_wr.done_ck[s].func);
          a_wr_done_order :
          assert (f < NF && wr_sent[f].size() != 0
                  && wr_sent[f][0] == u_axi.u_wr_path.u_wr.done_cookie[s]);
          if (f < NF && wr_sent[f].size() != 0) begin
            void'(wr_sent[f].pop_front());
          end
        end
      end
      for (int f = 0; f < NF; f++) begin
        if (u_axi.u_wr_path.u_wr.req_valid && u_axi.u_wr_path.u_wr.req_ready
            && u_axi.u_wr_path.u_wr.req_func == FUNC_W'(f)) begin
          wr_sent[f].push_back(u_axi.u_wr_path.u_wr.req_cookie);
        end
      end
    end
  end

endmodule

bind ebl_dma_req ebl_dma_req_chk #(
    .NF      (NF),
    .NUM_TAGS(NUM_TAGS),
    .BLK_ID_W(BLK_ID_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reset_quar(reset_quar),
    .arready(axi.arready),
    .awready(axi.awready),
    .bvalid(axi.bvalid),
    .bready(axi.bready),
    .bid(axi.bid),
    .bresp(axi.bresp),
    .desc_alloc(desc_alloc),
    .desc_in_use(u_desc.in_use[desc_index]),
    .desc_used(desc_used),
    .line_take(u_axi.u_wr_path.u_wbuf.line_take),
    .line_found(u_axi.u_wr_path.u_wbuf.line_found),
    .wline_rsv_total(u_axi.wline_rsv_total),
    .tag_alloc(tag_alloc),
    .tag_alloc_found(u_tags.alloc_found),
    .tag_alloc_free(u_tags.dma_free[u_tags.dma_index]),
    .int_take(u_tags.int_take),
    .int_tag_free(u_tags.int_free[u_tags.int_index]),
    .rsv_commit(rsv_commit),
    .dtag_avail(dtag_avail),
    .rsv_tags(rsv_tags),
    .retire_valid(u_tags.retire_found),
    .retire_free(u_tags.state[u_tags.retire_pick] == 2'd0),
    .alloc_in_lane(u_tags.retire_lane[$clog2(NUM_TAGS+ebl_pkg::INT_TAGS)'(u_tags.alloc_tag)]),
    .int_in_lane(u_tags.retire_lane[NUM_TAGS+int'(u_tags.int_index)]),
    .int_used(u_tags.int_used),
    .blk_alloc_go(u_rd_path.blk_alloc_go),
    .blk_alloc_ready(u_rd_path.blk_ready),
    .blk_alloc_num(u_rd_path.blk_alloc_num),
    .blk_alloc(u_rd_path.blk_alloc),
    .free_valid(rdctx.free_valid),
    .free_block(rdctx.free_block),
    .list_count(u_rd_path.u_blk.list_count),
    .fresh_row(u_rd_path.u_blk.fresh_row),
    .list_head_valid(u_rd_path.u_blk.list_head_valid),
    .blk_avail(u_rd_path.u_blk.avail),
    .blk_fits(u_rd_path.blk_fits),
    .rd_pick_valid(rd_pick_valid),
    .rd_iq_count(u_rd_path.u_rd.iq_count),
    .rd_iq_pop(u_rd_path.u_rd.iq_pop),
    .rd_to_err(u_rd_path.u_rd.to_err),
    .rd_return(rd_return),
    .rd_yield(rd_yield),
    .rd_burst_push(u_rd_path.u_rd.u_split.push),
    .rd_burst_full(u_rd_path.u_rd.u_split.u_burst_fifo.full),
    .rd_int_ctx(int_ctx_valid),
    .rd_own_valid(u_rd_path.u_rd.u_split.own_valid),
    .rd_own_tag(u_rd_path.u_rd.u_split.own_tag),
    .rd_good_arm(u_rd_path.u_rd.good_arm),
    .rd_ahead(u_desc.ahead),
    .rd_queued(u_desc.count[0]),
    .rd_rdy(tx_rd.rdy),
    .rd_gnt(tx_rd.gnt),
    .rd_gnt_func(tx_rd.gnt_func),
    .rd_req_valid(tx_rd.req_valid),
    .rd_req_ready(tx_rd.req_ready),
    .rd_req_tag(tx_rd.req_tag),
    .wr_rdy(tx_wr.rdy),
    .wr_gnt(tx_wr.gnt),
    .wr_gnt_func(tx_wr.gnt_func),
    .wr_req_valid(tx_wr.req_valid),
    .wr_req_ready(tx_wr.req_ready),
    .wr_req_addr(tx_wr.req_addr),
    .rd_req_push(u_rd_path.u_rd_issue.grant_q),
    .rd_req_fifo_full(u_rd_path.u_rd_issue.u_req_fifo.full),
    .wr_req_push(u_axi.u_wr_path.u_wr.g1_valid),
    .wr_req_fifo_full(u_axi.u_wr_path.u_wr.u_req_fifo.full),
    .job_fifo_full(u_axi.u_wr_path.u_wr.u_job_fifo.full),
    .job_push(u_axi.u_wr_path.u_wr.job_push),
    .bq_count(u_axi.u_wr_path.u_wr.bq_count),
    .wq_full(u_axi.u_wr_path.u_wbuf.u_wq_fifo.full),
    .wq_push(u_axi.wq_push),
    .cancel_valid(xlate.cancel_valid),
    .rsp_valid(xlate.rsp_valid),
    .rsp_desc(xlate.rsp_desc),
    .cancel_desc(xlate.cancel_desc)
);
