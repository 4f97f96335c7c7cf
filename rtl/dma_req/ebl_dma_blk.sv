// ============================================================================
// ebl_dma_blk.sv : banked read block free lists
// ============================================================================

module ebl_dma_blk
  import ebl_pkg::*;
#(
    parameter int BLK_NUM     = 2048,
    parameter int BLK_ID_W    = 11,
    parameter int ALLOC_LANES = 4
) (
    input logic clk,
    input logic rst_n,

    // whole-burst reservation
    input  logic [6:0] rsv_count,
    output logic       rsv_fits,
    input  logic       rsv_commit,

    // allocation of up to four blocks on consecutive banks
    input  logic [            2:0]               alloc_num,
    output logic [ALLOC_LANES-1:0][BLK_ID_W-1:0] alloc_block,

    // blocks given back by the drain
    input logic [SEGS-1:0]               free_valid,
    input logic [SEGS-1:0][BLK_ID_W-1:0] free_block
);

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int BANKS = 8;
  localparam int BANK_W = 3;
  localparam int BANK_BLKS = BLK_NUM / BANKS;
  localparam int ROW_W = BLK_ID_W - BANK_W;
  localparam int CNT_W = ROW_W + 1;

  // ==========================================================================
  // Free maps, one per data bank
  // ==========================================================================

  logic [BANKS-1:0][BANK_BLKS-1:0] free_map;
  logic [BANKS-1:0]                bank_found;
  logic [BANKS-1:0][    ROW_W-1:0] bank_row;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    ebl_ffs2 #(
        .N    (BANK_BLKS),
        .GROUP(16)
    ) u_ffs (
        .vec  (free_map[b]),
        .found(bank_found[b]),
        .idx  (bank_row[b])
    );
  end

  // ==========================================================================
  // Allocation lanes
  // ==========================================================================

  logic [     BANK_W-1:0]             alloc_ptr;
  logic [ALLOC_LANES-1:0][BANK_W-1:0] lane_bank;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               alloc_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      BANKS-1:0]             take;

  always_comb begin
    take     = '0;
    alloc_ok = 1'b1;
    for (int l = 0; l < ALLOC_LANES; l++) begin
      lane_bank[l]   = alloc_ptr + BANK_W'(l);
      alloc_block[l] = {bank_row[lane_bank[l]], lane_bank[l]};
      if (l < int'(alloc_num)) begin
        take[lane_bank[l]] = 1'b1;
        alloc_ok           = alloc_ok && bank_found[lane_bank[l]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_map  <= '1;
      alloc_ptr <= '0;
    end else begin
      alloc_ptr <= alloc_ptr + BANK_W'(alloc_num);
      for (int b = 0; b < BANKS; b++) begin
        if (take[b]) begin
          free_map[b][bank_row[b]] <= 1'b0;
        end
      end
      for (int s = 0; s < SEGS; s++) begin
        if (free_valid[s]) begin
          free_map[free_block[s][BANK_W-1:0]][free_block[s][BLK_ID_W-1:BANK_W]] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Reservation counts per bank
  // ==========================================================================

  // A burst of n blocks uses banks ptr .. ptr+n-1, wrapping, in the order in
  // which the lanes will later allocate them, so the count check is exact.
  logic [BANK_W-1:0]            rsv_ptr;
  logic [ BANKS-1:0][CNT_W-1:0] avail;
  logic [ BANKS-1:0][CNT_W-1:0] need;
  logic [ BANKS-1:0][      1:0] freed;

  always_comb begin
    rsv_fits = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      need[b] = CNT_W'(rsv_count[6:3])
              + CNT_W'((BANK_W'(b) - rsv_ptr) < BANK_W'(rsv_count[2:0])
                       && rsv_count[2:0] != '0);
      if (avail[b] < need[b]) begin
        rsv_fits = 1'b0;
      end
      freed[b] = '0;
      for (int s = 0; s < SEGS; s++) begin
        if (free_valid[s] && free_block[s][BANK_W-1:0] == BANK_W'(b)) begin
          freed[b] = freed[b] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsv_ptr <= '0;
      for (int b = 0; b < BANKS; b++) begin
        avail[b] <= CNT_W'(BANK_BLKS);
      end
    end else begin
      if (rsv_commit) begin
        rsv_ptr <= rsv_ptr + BANK_W'(rsv_count[2:0]);
      end
      for (int b = 0; b < BANKS; b++) begin
        avail[b] <= avail[b] + CNT_W'(freed[b]) - (rsv_commit ? need[b] : '0);
      end
    end
  end

endmodule
