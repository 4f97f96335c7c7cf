// ============================================================================
// ebl_blocks_formal.sv : proof harness of the block free lists
// ============================================================================

module ebl_blocks_formal
  import ebl_pkg::*;
#(
    parameter int BLK_NUM  = 16,
    parameter int BLK_ID_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [6:0] rsv_count,
    input logic       rsv_commit,

    input logic [3:0] alloc_num,
    input logic       alloc_go,

    input logic [SEGS-1:0]               free_valid,
    input logic [SEGS-1:0][BLK_ID_W-1:0] free_block
);

  localparam int BANKS = 8;
  localparam int BANK_W = 3;
  localparam int BANK_BLKS = BLK_NUM / BANKS;
  localparam int ROW_W = BLK_ID_W - BANK_W;
  localparam int CNT_W = ROW_W + 1;
  localparam int LEFT_W = $clog2(BLK_NUM + 1);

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
  // Unit
  // ==========================================================================

  logic                                    rsv_fits;
  logic                                    alloc_ready;
  logic [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] alloc_block;

  ebl_dma_blk #(
      .BLK_NUM (BLK_NUM),
      .BLK_ID_W(BLK_ID_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsv_count  (rsv_count),
      .rsv_fits   (rsv_fits),
      .rsv_commit (rsv_commit),
      .alloc_num  (alloc_num),
      .alloc_ready(alloc_ready),
      .alloc_go   (alloc_go),
      .alloc_block(alloc_block),
      .free_valid (free_valid),
      .free_block (free_block)
  );

  // ==========================================================================
  // Shadow of every block
  // ==========================================================================

  // out: handed out and not yet freed
  logic [ BLK_NUM-1:0] out;
  logic [ BLK_NUM-1:0] handed;
  logic [ BLK_NUM-1:0] freed;
  logic [  LEFT_W-1:0] rsv_left;

  always_comb begin
    handed = '0;
    freed  = '0;
    if (alloc_go) begin
      for (int l = 0; l < CHUNK_MAX_BLKS; l++) begin
        if (l < int'(alloc_num)) begin
          handed[alloc_block[l]] = 1'b1;
        end
      end
    end
    for (int s = 0; s < SEGS; s++) begin
      if (free_valid[s]) begin
        freed[free_block[s]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out      <= '0;
      rsv_left <= '0;
    end else begin
      out      <= (out | handed) & ~freed;
      rsv_left <= rsv_left + (rsv_commit ? LEFT_W'(rsv_count) : '0) -
          (alloc_go ? LEFT_W'(alloc_num) : '0);
    end
  end

  // ==========================================================================
  // Contracts of the read engine and the buffer
  // ==========================================================================

  // A burst commits its reservation only when it fits, and its chunks take
  // one to eight blocks each from it, in order, when the lists are ready.
  // The buffer frees only blocks it holds, at most one per bank a cycle.
  always_comb begin
    if (rst_n && started) begin
      assume (!rsv_commit || rsv_fits);
      assume (!alloc_go || (alloc_ready && alloc_num != '0 && alloc_num <= 4'(CHUNK_MAX_BLKS) &&
                            LEFT_W'(alloc_num) <= rsv_left));
      for (int s = 0; s < SEGS; s++) begin
        assume (!free_valid[s] || out[free_block[s]]);
      end
      assume (!(&free_valid && free_block[0][BANK_W-1:0] == free_block[1][BANK_W-1:0]));
    end
  end

  // ==========================================================================
  // Helper invariants
  // ==========================================================================

  // Every block below its bank's fresh count is in exactly one place: out,
  // in the list head or in the list RAM between its read and write pointers.
  logic [BANKS-1:0][BANK_BLKS-1:0][ROW_W-1:0] list_mem;

  for (genvar b = 0; b < BANKS; b++) begin : g_list
    for (genvar i = 0; i < BANK_BLKS; i++) begin : g_row
      assign list_mem[b][i] = dut.g_bank[b].u_list_ram.g_flops.mem[i];
    end
  end

  logic [BLK_NUM-1:0] h_place;
  logic [  BANKS-1:0] h_bank;
  logic [  BANKS-1:0] h_rsv;
  logic               h_ptr;

  always_comb begin
    logic [LEFT_W-1:0] unalloc;
    logic [LEFT_W-1:0] free_blocks;

    h_ptr = (dut.rsv_ptr == BANK_W'(32'(dut.alloc_ptr) + 32'(rsv_left)));
    for (int b = 0; b < BANKS; b++) begin
      h_bank[b] = dut.fresh_row[b] <= CNT_W'(BANK_BLKS) &&
          dut.list_count[b] <= CNT_W'(BANK_BLKS) &&
          ROW_W'(dut.wr_ptr[b] - dut.rd_ptr[b]) == ROW_W'(dut.list_count[b]);
      for (int r = 0; r < BANK_BLKS; r++) begin
        logic [BLK_ID_W-1:0] id;
        logic [         2:0] places;
        id = {ROW_W'(r), BANK_W'(b)};
        places = 3'(out[id]) +
            3'(dut.list_head_valid[b] && dut.list_head[b] == ROW_W'(r));
        for (int i = 0; i < BANK_BLKS; i++) begin
          if (CNT_W'(ROW_W'(i - 32'(dut.rd_ptr[b]))) < dut.list_count[b] &&
              list_mem[b][i] == ROW_W'(r)) begin
            places = places + 3'd1;
          end
        end
        if (CNT_W'(r) < dut.fresh_row[b]) begin
          h_place[id] = (places == 3'd1);
        end else begin
          h_place[id] = (places == 3'd0);
        end
      end

      // blocks of this bank reserved but not yet handed out
      unalloc = LEFT_W'(rsv_left >> BANK_W) +
          LEFT_W'(BANK_W'(BANK_W'(b) - dut.alloc_ptr) < BANK_W'(rsv_left));
      free_blocks = LEFT_W'(CNT_W'(BANK_BLKS) - dut.fresh_row[b]) +
          LEFT_W'(dut.list_count[b]) + LEFT_W'(dut.list_head_valid[b]);
      h_rsv[b] = (LEFT_W'(dut.avail[b]) + unalloc == free_blocks);
    end
  end

  h_block_place :
  assert property (@(posedge clk) !(rst_n && started) || &h_place);
  h_bank_counts :
  assert property (@(posedge clk) !(rst_n && started) || &h_bank);
  h_rsv_counts :
  assert property (@(posedge clk) !(rst_n && started) || &h_rsv);
  h_rsv_ptr :
  assert property (@(posedge clk) !(rst_n && started) || h_ptr);

  // ==========================================================================
  // Properties
  // ==========================================================================

  // a block is handed out only while it is not out already
  logic twice;

  always_comb begin
    twice = 1'b0;
    if (alloc_go) begin
      for (int l = 0; l < CHUNK_MAX_BLKS; l++) begin
        if (l < int'(alloc_num) && out[alloc_block[l]]) begin
          twice = 1'b1;
        end
      end
    end
  end

  blk_not_out :
  assert property (@(posedge clk) !(rst_n && started && twice));

  // A chunk covered by the reservation finds a head, or a refill under way,
  // in every bank it takes, so a reserved block is always there.
  logic short;

  always_comb begin
    short = 1'b0;
    if (alloc_num != '0 && alloc_num <= 4'(CHUNK_MAX_BLKS) && LEFT_W'(alloc_num) <= rsv_left) begin
      for (int b = 0; b < BANKS; b++) begin
        if (dut.take[b] && !dut.head_ok[b] && dut.list_count[b] == '0) begin
          short = 1'b1;
        end
      end
    end
  end

  blk_reserved_there :
  assert property (@(posedge clk) !(rst_n && started && short));

  // ==========================================================================
  // Cover
  // ==========================================================================

  // reached: a block handed out again after it was freed
  logic [BLK_NUM-1:0] was_freed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_freed <= '0;
    end else begin
      was_freed <= was_freed | freed;
    end
  end

  blk_reused_reached :
  cover property (@(posedge clk) rst_n && started && |(handed & was_freed));

endmodule
