// ============================================================================
// ebl_cpl_buf_bank.sv : banked read data SRAM and write queues
// ============================================================================

module ebl_cpl_buf_bank
  import ebl_pkg::*;
#(
    parameter int RDBUF_BYTES = 131072,
    parameter int BLK_ID_W    = 11,
    parameter int BLK_NUM     = RDBUF_BYTES / BLK_BYTES,
    parameter int WQ_DEPTH    = 6,
    parameter int WQ_INFLIGHT = 5,
    parameter int BANKS       = 8,
    parameter int QUEUES      = BANKS * SEGS
) (
    input logic clk,
    input logic rst_n,

    // completion block writes
    input logic [SEGS-1:0][      1:0]               write,
    input logic [SEGS-1:0][      1:0][BLK_ID_W-1:0] write_block,
    input logic [SEGS-1:0][SEG_W-1:0]               write_main,
    input logic [SEGS-1:0][SEG_W-1:0]               write_extra,

    // Drain reads, one-cycle latency
    input  logic [1:0]               read,
    input  logic [1:0][BLK_ID_W-1:0] read_block,
    output logic [1:0][   SEG_W-1:0] read_data,

    // blocks given back
    input logic [1:0]               free,
    input logic [1:0][BLK_ID_W-1:0] free_block,

    // block state for the drain
    output logic [BLK_NUM-1:0] blk_queued,
    output logic [BLK_NUM-1:0] blk_written,

    // completion lanes may move
    output logic lane_ready,

    // observation for the checker
    output logic [QUEUES-1:0]               wq_push,
    output logic [QUEUES-1:0]               wq_full,
    output logic [ BANKS-1:0]               bank_write,
    output logic [ BANKS-1:0][BLK_ID_W-1:0] bank_write_block
);

  localparam int BANK_W  = $clog2(BANKS);
  localparam int ROWS    = BLK_NUM / BANKS;
  localparam int ROW_W   = BLK_ID_W - BANK_W;
  localparam int ENTRY_W = ROW_W + SEG_W;
  localparam int COUNT_W = $clog2(WQ_DEPTH + 1);

  // ==========================================================================
  // Write queues, one per bank and lane
  // ==========================================================================

  // Each lane writes at most two blocks of one chunk per beat, and they sit
  // in consecutive banks, so every queue takes at most one push a cycle.
  logic [BANKS-1:0][SEGS-1:0]              q_push;
  logic [BANKS-1:0][SEGS-1:0][ENTRY_W-1:0] q_push_data;
  logic [BANKS-1:0][SEGS-1:0]              q_full;
  logic [BANKS-1:0][SEGS-1:0]              q_pop;
  logic [BANKS-1:0][SEGS-1:0][ENTRY_W-1:0] q_head;
  logic [BANKS-1:0][SEGS-1:0]              q_empty;
  logic [BANKS-1:0][SEGS-1:0][COUNT_W-1:0] q_count;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int l = 0; l < SEGS; l++) begin
        q_push[b][l]      = 1'b0;
        q_push_data[b][l] = {ROW_W'(write_block[l][0] >> BANK_W), write_main[l]};
        if (write[l][0] && write_block[l][0][BANK_W-1:0] == BANK_W'(b)) begin
          q_push[b][l] = 1'b1;
        end
        if (write[l][1] && write_block[l][1][BANK_W-1:0] == BANK_W'(b)) begin
          q_push[b][l]      = 1'b1;
          q_push_data[b][l] = {ROW_W'(write_block[l][1] >> BANK_W), write_extra[l]};
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_queue
    for (genvar l = 0; l < SEGS; l++) begin : g_lane
      ebl_sync_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(WQ_DEPTH)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (1'b0),
          .push     (q_push[b][l]),
          .push_data(q_push_data[b][l]),
          .full     (q_full[b][l]),
          .pop      (q_pop[b][l]),
          .pop_data (q_head[b][l]),
          .empty    (q_empty[b][l]),
          .count    (q_count[b][l])
      );

      assign wq_push[b*SEGS+l] = q_push[b][l];
      assign wq_full[b*SEGS+l] = q_full[b][l];
    end
  end

  // ==========================================================================
  // Lane ready
  // ==========================================================================

  // Up to WQ_INFLIGHT beats are past the ready decision and not yet in a
  // queue, each with at most one block for any queue.
  logic running;
  logic room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  always_comb begin
    room = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      for (int l = 0; l < SEGS; l++) begin
        if (q_count[b][l] > COUNT_W'(WQ_DEPTH - WQ_INFLIGHT)) begin
          room = 1'b0;
        end
      end
    end
  end

  assign lane_ready = running && room;

  // ==========================================================================
  // Bank ports, drain first
  // ==========================================================================

  logic [BANKS-1:0]            bank_read;
  logic [BANKS-1:0][ROW_W-1:0] bank_read_row;
  logic [BANKS-1:0]            bank_lane;
  logic [BANKS-1:0]            lane_turn;
  logic [BANKS-1:0][ROW_W-1:0] write_row;
  logic [BANKS-1:0][SEG_W-1:0] write_data;
  logic [BANKS-1:0][SEG_W-1:0] bank_rdata;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_read[b]     = 1'b0;
      bank_read_row[b] = '0;
      for (int k = 0; k < 2; k++) begin
        if (read[k] && read_block[k][BANK_W-1:0] == BANK_W'(b)) begin
          bank_read[b]     = 1'b1;
          bank_read_row[b] = ROW_W'(read_block[k] >> BANK_W);
        end
      end

      // Alternate lanes when both wait
      bank_lane[b]  = q_empty[b][0] || (!q_empty[b][1] && lane_turn[b]);
      bank_write[b] = !bank_read[b] && !q_empty[b][bank_lane[b]];
      for (int l = 0; l < SEGS; l++) begin
        q_pop[b][l] = bank_write[b] && (bank_lane[b] == 1'(l));
      end
      {write_row[b], write_data[b]} = q_head[b][bank_lane[b]];
      bank_write_block[b] = {write_row[b], BANK_W'(b)};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_turn <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (bank_write[b]) begin
          lane_turn[b] <= !bank_lane[b];
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    ebl_ram_1rw #(
        .WIDTH(SEG_W),
        .DEPTH(ROWS)
    ) u_ram (
        .clk  (clk),
        .en   (bank_read[b] || bank_write[b]),
        .we   (bank_write[b]),
        .addr (bank_read[b] ? bank_read_row[b] : write_row[b]),
        .wdata(write_data[b]),
        .rdata(bank_rdata[b])
    );
  end

  logic [1:0][BANK_W-1:0] read_bank_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (read[k]) begin
        read_bank_q[k] <= read_block[k][BANK_W-1:0];
      end
    end
  end

  assign read_data[0] = bank_rdata[read_bank_q[0]];
  assign read_data[1] = bank_rdata[read_bank_q[1]];

  // ==========================================================================
  // Block state
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blk_queued  <= '0;
      blk_written <= '0;
    end else begin
      for (int l = 0; l < SEGS; l++) begin
        for (int k = 0; k < 2; k++) begin
          if (write[l][k]) begin
            blk_queued[write_block[l][k]] <= 1'b1;
          end
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        if (bank_write[b]) begin
          blk_queued[bank_write_block[b]]  <= 1'b0;
          blk_written[bank_write_block[b]] <= 1'b1;
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (free[k]) begin
          blk_written[free_block[k]] <= 1'b0;
        end
      end
    end
  end

endmodule
