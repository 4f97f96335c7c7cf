// ============================================================================
// ebl_dma_blk.sv : read block free lists, one per bank
// ============================================================================

module ebl_dma_blk
  import ebl_pkg::*;
  import ebl_dma_pkg::*;
#(
    parameter int BLK_NUM  = 2048,
    parameter int BLK_ID_W = 11
) (
    input logic clk,
    input logic rst_n,

    // whole-burst reservation
    input  logic [BURST_BLKS_W-1:0] rsv_count,
    output logic                    rsv_fits,
    input  logic                    rsv_commit,

    // Chunk allocation
    input  logic [  CHUNK_BLKS_W-1:0]               alloc_num,
    output logic                                    alloc_ready,
    input  logic                                    alloc_go,
    output logic [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] alloc_block,

    // The buffer never gives back two blocks of one bank in a cycle.
    input logic [SEGS-1:0]               free_valid,
    input logic [SEGS-1:0][BLK_ID_W-1:0] free_block
);

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int BANKS     = 8;
  localparam int BANK_W    = 3;
  localparam int BANK_BLKS = BLK_NUM / BANKS;
  localparam int ROW_W     = BLK_ID_W - BANK_W;
  localparam int CNT_W     = ROW_W + 1;

  // ==========================================================================
  // Bank take masks
  // ==========================================================================

  logic [BANK_W-1:0]            alloc_ptr;
  logic [ BANKS-1:0]            take;
  logic [ BANKS-1:0]            head_ok;
  logic [ BANKS-1:0][ROW_W-1:0] head_row;
  logic [ BANKS-1:0]            freed;

  // Lane l takes bank alloc_ptr + l.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      take[b] = alloc_num[BANK_W] || ((BANK_W'(b) - alloc_ptr) < alloc_num[BANK_W-1:0]);
    end
    for (int l = 0; l < CHUNK_MAX_BLKS; l++) begin
      logic [BANK_W-1:0] bank;
      bank           = alloc_ptr + BANK_W'(l);
      alloc_block[l] = {head_row[bank], bank};
    end
  end

  assign alloc_ready = &(head_ok | ~take);

  always_comb begin
    freed = '0;
    for (int s = 0; s < SEGS; s++) begin
      if (free_valid[s]) begin
        freed[free_block[s][BANK_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
    end else if (alloc_go) begin
      alloc_ptr <= alloc_ptr + BANK_W'(alloc_num);
    end
  end

  // ==========================================================================
  // Free lists
  // ==========================================================================

  // Rows never handed out since reset are counted, not listed, so the lists
  // need no fill after reset. A bank hands out its unused rows first.
  logic [BANKS-1:0][CNT_W-1:0] fresh_row;
  logic [BANKS-1:0][CNT_W-1:0] list_count;
  logic [BANKS-1:0][ROW_W-1:0] wr_ptr;
  logic [BANKS-1:0][ROW_W-1:0] rd_ptr;
  logic [BANKS-1:0]            list_head_valid;
  logic [BANKS-1:0][ROW_W-1:0] list_head;
  logic [BANKS-1:0]            list_read;
  logic [BANKS-1:0][ROW_W-1:0] free_row;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic fresh_left;
    logic pop;
    logic list_pop;

    assign fresh_left   = (fresh_row[b] < CNT_W'(BANK_BLKS));
    assign head_ok[b]   = fresh_left || list_head_valid[b];
    assign head_row[b]  = fresh_left ? ROW_W'(fresh_row[b]) : list_head[b];
    assign pop          = alloc_go && take[b];
    assign list_pop     = pop && !fresh_left;

    // Head refill
    assign list_read[b] = (list_count[b] != '0) && (list_pop || !list_head_valid[b]);

    always_comb begin
      free_row[b] = '0;
      for (int s = 0; s < SEGS; s++) begin
        if (free_valid[s] && free_block[s][BANK_W-1:0] == BANK_W'(b)) begin
          free_row[b] = free_block[s][BLK_ID_W-1:BANK_W];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fresh_row[b]       <= '0;
        list_count[b]      <= '0;
        wr_ptr[b]          <= '0;
        rd_ptr[b]          <= '0;
        list_head_valid[b] <= 1'b0;
      end else begin
        if (pop && fresh_left) begin
          fresh_row[b] <= fresh_row[b] + 1'b1;
        end
        if (freed[b]) begin
          wr_ptr[b] <= wr_ptr[b] + 1'b1;
        end
        if (list_read[b]) begin
          rd_ptr[b] <= rd_ptr[b] + 1'b1;
        end
        list_count[b] <= list_count[b] + CNT_W'(freed[b]) - CNT_W'(list_read[b]);
        if (list_read[b]) begin
          list_head_valid[b] <= 1'b1;
        end else if (list_pop) begin
          list_head_valid[b] <= 1'b0;
        end
      end
    end

    ebl_ram_1r1w #(
        .WIDTH(ROW_W),
        .DEPTH(BANK_BLKS)
    ) u_list_ram (
        .clk  (clk),
        .we   (freed[b]),
        .waddr(wr_ptr[b]),
        .wdata(free_row[b]),
        .re   (list_read[b]),
        .raddr(rd_ptr[b]),
        .rdata(list_head[b])
    );
  end

  // ==========================================================================
  // Reservation counts per bank
  // ==========================================================================

  // A burst of n blocks uses banks ptr .. ptr+n-1, wrapping, in the order in
  // which its chunks later allocate them, so the count check is exact.
  logic [BANK_W-1:0]            rsv_ptr;
  logic [ BANKS-1:0][CNT_W-1:0] avail;
  logic [ BANKS-1:0]            extra;
  logic [ BANKS-1:0][CNT_W-1:0] need;
  logic [ BANKS-1:0]            bank_fits;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      extra[b] = (BANK_W'(b) - rsv_ptr) < rsv_count[BANK_W-1:0];
      need[b] = CNT_W'(rsv_count[BURST_BLKS_W-1:BANK_W]) + CNT_W'(extra[b]);
      bank_fits[b] = extra[b] ? (avail[b] > CNT_W'(rsv_count[BURST_BLKS_W-1:BANK_W]))
                              : (avail[b] >= CNT_W'(rsv_count[BURST_BLKS_W-1:BANK_W]));
    end
  end

  assign rsv_fits = &bank_fits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsv_ptr <= '0;
      for (int b = 0; b < BANKS; b++) begin
        avail[b] <= CNT_W'(BANK_BLKS);
      end
    end else begin
      if (rsv_commit) begin
        rsv_ptr <= rsv_ptr + BANK_W'(rsv_count[BANK_W-1:0]);
      end
      for (int b = 0; b < BANKS; b++) begin
        avail[b] <= avail[b] + CNT_W'(freed[b]) - (rsv_commit ? need[b] : '0);
      end
    end
  end

endmodule
