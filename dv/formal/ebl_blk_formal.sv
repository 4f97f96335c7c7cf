// ============================================================================
// ebl_blk_formal.sv : proof harness of the read block free lists
// ============================================================================

module ebl_blk_formal
  import ebl_pkg::*;
#(
    parameter int BLK_NUM     = 32,
    parameter int BLK_ID_W    = 5,
    parameter int ALLOC_LANES = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [6:0] rsv_count,
    input logic       rsv_commit,
    input logic [2:0] alloc_num,

    input logic [SEGS-1:0]               free_valid,
    input logic [SEGS-1:0][BLK_ID_W-1:0] free_block
);

  localparam int BANKS = 8;
  localparam int BANK_W = 3;
  localparam int CNT_W = 8;

  logic                                  rsv_fits;
  logic [ALLOC_LANES-1:0][BLK_ID_W-1:0]  alloc_block;

  ebl_dma_blk #(
      .BLK_NUM    (BLK_NUM),
      .BLK_ID_W   (BLK_ID_W),
      .ALLOC_LANES(ALLOC_LANES)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsv_count  (rsv_count),
      .rsv_fits   (rsv_fits),
      .rsv_commit (rsv_commit),
      .alloc_num  (alloc_num),
      .alloc_block(alloc_block),
      .free_valid (free_valid),
      .free_block (free_block)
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
  // Blocks held and blocks reserved per bank
  // ==========================================================================

  logic [BLK_NUM-1:0]            owned;
  logic [  BANKS-1:0][CNT_W-1:0] reserved;
  logic [  BANKS-1:0][CNT_W-1:0] need;
  logic [  BANKS-1:0][CNT_W-1:0] taken;
  logic [BLK_NUM-1:0]            alloc_map;
  logic [BLK_NUM-1:0]            free_map;

  always_comb begin
    taken     = '0;
    alloc_map = '0;
    free_map  = '0;
    for (int l = 0; l < ALLOC_LANES; l++) begin
      if (l < int'(alloc_num)) begin
        taken[alloc_block[l][BANK_W-1:0]] = taken[alloc_block[l][BANK_W-1:0]] + 1'b1;
        alloc_map[alloc_block[l]] = 1'b1;
      end
    end
    for (int s = 0; s < SEGS; s++) begin
      if (free_valid[s]) begin
        free_map[free_block[s]] = 1'b1;
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      need[b] = CNT_W'(dut.need[b]);
    end
  end

  // Contract of the read engine and the buffer: a burst of at most the pool
  // is reserved only when it fits, its blocks are allocated in reservation
  // order, at most four a cycle, and the buffer frees each allocated block
  // once.
  always_comb begin
    if (rst_n && started) begin
      assume (!rsv_commit || (rsv_fits && int'(rsv_count) <= BLK_NUM));
      assume (int'(alloc_num) <= ALLOC_LANES);
      for (int b = 0; b < BANKS; b++) begin
        assume (taken[b] <= reserved[b]);
      end
      for (int s = 0; s < SEGS; s++) begin
        assume (!free_valid[s] || owned[free_block[s]]);
      end
      assume (!(free_valid[0] && free_valid[1] && free_block[0] == free_block[1]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned    <= '0;
      reserved <= '0;
    end else begin
      owned <= (owned | alloc_map) & ~free_map;
      for (int b = 0; b < BANKS; b++) begin
        reserved[b] <= reserved[b] - taken[b] + (rsv_commit ? need[b] : '0);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic handed_twice;
  logic map_wrong;
  logic count_wrong;

  always_comb begin
    handed_twice = 1'b0;
    for (int l = 0; l < ALLOC_LANES; l++) begin
      if (l < int'(alloc_num) && owned[alloc_block[l]]) begin
        handed_twice = 1'b1;
      end
      for (int m = 0; m < l; m++) begin
        if (m < int'(alloc_num) && l < int'(alloc_num) && alloc_block[l] == alloc_block[m]) begin
          handed_twice = 1'b1;
        end
      end
    end
    map_wrong = 1'b0;
    for (int i = 0; i < BLK_NUM; i++) begin
      if (dut.free_map[i%BANKS][i/BANKS] == owned[i]) begin
        map_wrong = 1'b1;
      end
    end
    count_wrong = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      logic [CNT_W-1:0] free_count;
      free_count = '0;
      for (int r = 0; r < BLK_NUM / BANKS; r++) begin
        free_count = free_count + CNT_W'(!owned[r*BANKS+b]);
      end
      if (CNT_W'(dut.avail[b]) + reserved[b] != free_count
          || reserved[b] > CNT_W'(BLK_NUM / BANKS)) begin
        count_wrong = 1'b1;
      end
    end
  end

  // a block is never handed out while an earlier owner still holds it
  block_once :
  assert property (@(posedge clk) !(rst_n && started && handed_twice));

  // the free maps and the reservation counts agree with the blocks held
  free_map_exact :
  assert property (@(posedge clk) !(rst_n && started && map_wrong));

  avail_exact :
  assert property (@(posedge clk) !(rst_n && started && count_wrong));

  // reached: four blocks taken while two are given back
  reuse_reached :
  cover property (@(posedge clk) rst_n && started && alloc_num == 3'd4 && free_valid == '1);

endmodule
