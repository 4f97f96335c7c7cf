// ============================================================================
// ebl_rx_pair_queue.sv : ordered queue taking two entries a cycle
// ============================================================================

module ebl_rx_pair_queue #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(2 * DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0]            push,
    input logic [1:0][WIDTH-1:0] push_data,

    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  localparam int BANK_COUNT_W = $clog2(DEPTH + 1);

  logic                               write_bank_q;
  logic                               read_bank_q;
  logic [      1:0]                   bank_push;
  logic [      1:0][       WIDTH-1:0] bank_data;
  logic [      1:0]                   bank_pop;
  logic [      1:0][       WIDTH-1:0] bank_head;
  logic [      1:0]                   bank_empty;
  logic [      1:0]                   bank_full;
  logic [      1:0][BANK_COUNT_W-1:0] bank_count;
  logic [WIDTH-1:0]                   first;

  // ==========================================================================
  // Banks, written and read in turn
  // ==========================================================================

  // A lone entry on push[1] is written as the first one.
  assign first = push[0] ? push_data[0] : push_data[1];

  always_comb begin
    bank_push = '0;
    bank_data = '0;
    if (push[0] || push[1]) begin
      bank_push[write_bank_q] = 1'b1;
      bank_data[write_bank_q] = first;
    end
    if (push[0] && push[1]) begin
      bank_push[!write_bank_q] = 1'b1;
      bank_data[!write_bank_q] = push_data[1];
    end
    bank_pop = '0;
    bank_pop[read_bank_q] = pop;
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    ebl_sync_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (1'b0),
        .push     (bank_push[b]),
        .push_data(bank_data[b]),
        .full     (bank_full[b]),
        .pop      (bank_pop[b]),
        .pop_data (bank_head[b]),
        .empty    (bank_empty[b]),
        .count    (bank_count[b])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_bank_q <= 1'b0;
      read_bank_q  <= 1'b0;
    end else begin
      if (push[0] ^ push[1]) begin
        write_bank_q <= !write_bank_q;
      end
      if (pop && !empty) begin
        read_bank_q <= !read_bank_q;
      end
    end
  end

  assign pop_data = bank_head[read_bank_q];
  assign empty    = bank_empty[read_bank_q];
  assign count    = COUNT_W'(bank_count[0]) + COUNT_W'(bank_count[1]);

  // The owner sizes its pushes from count, so a full bank is never written.
  logic unused_full;
  assign unused_full = ^bank_full;

endmodule
