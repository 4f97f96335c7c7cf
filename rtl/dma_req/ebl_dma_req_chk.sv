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
    input logic [     2:0]               blk_alloc_num,
    input logic                          blk_alloc_ok,
    input logic [SEGS-1:0]               free_valid,
    input logic [SEGS-1:0][BLK_ID_W-1:0] free_block,
    input logic [SEGS-1:0]               free_was_free,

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
  a_blk_alloc :
  assert property (blk_alloc_num != '0 |-> blk_alloc_ok);
  for (genvar s = 0; s < SEGS; s++) begin : g_free
    a_blk_free_once :
    assert property (free_valid[s] |-> !free_was_free[s]);
  end
  a_blk_free_banks :
  assert property (&free_valid |-> free_block[0][2:0] != free_block[1][2:0]);

  // ==========================================================================
  // Transmit sources and queues
  // ==========================================================================

  a_rd_gnt_gap :
  assert property (rd_gnt |=> !rd_gnt);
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
    .line_take(u_wbuf.line_take),
    .line_found(u_wbuf.line_found),
    .wline_rsv_total(wline_rsv_total),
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
    .blk_alloc_num(blk_alloc_num),
    .blk_alloc_ok(u_blk.alloc_ok),
    .free_valid(rdctx.free_valid),
    .free_block(rdctx.free_block),
    .free_was_free({
      u_blk.free_map[rdctx.free_block[1][2:0]][rdctx.free_block[1][BLK_ID_W-1:3]],
      u_blk.free_map[rdctx.free_block[0][2:0]][rdctx.free_block[0][BLK_ID_W-1:3]]
    }),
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
    .rd_req_push(u_rd_issue.grant_q),
    .rd_req_fifo_full(u_rd_issue.u_req_fifo.full),
    .wr_req_push(u_wr.g1_valid),
    .wr_req_fifo_full(u_wr.u_req_fifo.full),
    .job_fifo_full(u_wr.u_job_fifo.full),
    .job_push(u_wr.job_push),
    .bq_count(u_wr.bq_count),
    .wq_full(u_wbuf.u_wq_fifo.full),
    .wq_push(wq_push),
    .cancel_valid(xlate.cancel_valid),
    .rsp_valid(xlate.rsp_valid),
    .rsp_desc(xlate.rsp_desc),
    .cancel_desc(xlate.cancel_desc)
);
