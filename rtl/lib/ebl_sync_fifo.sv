// ============================================================================
// ebl_sync_fifo.sv : synchronous show-ahead flop FIFO
// ============================================================================

module ebl_sync_fifo #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    output logic               full,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  logic [DEPTH-1:0][WIDTH-1:0] entries;
  logic [PTR_W-1:0]            rd_ptr;
  logic [PTR_W-1:0]            wr_ptr;
  logic                        do_push;
  logic                        do_pop;

  assign full    = (count == COUNT_W'(DEPTH));
  assign empty   = (count == '0);
  assign do_push = push && !full;
  assign do_pop  = pop && !empty;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      if (do_push) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (do_pop) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
      if (do_push && !do_pop) begin
        count <= count + 1'b1;
      end else if (do_pop && !do_push) begin
        count <= count - 1'b1;
      end
    end
  end

  // storage
  // A depth that is not a power of two keeps exactly DEPTH entries, so its
  // pointers select entries rather than index past the last one.
  if (DEPTH == (1 << PTR_W)) begin : g_index
    always_ff @(posedge clk) begin
      if (do_push) begin
        entries[wr_ptr] <= push_data;
      end
    end

    assign pop_data = entries[rd_ptr];
  end else begin : g_select
    always_ff @(posedge clk) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (do_push && wr_ptr == PTR_W'(i)) begin
          entries[i] <= push_data;
        end
      end
    end

    always_comb begin
      pop_data = entries[0];
      for (int i = 1; i < DEPTH; i++) begin
        if (rd_ptr == PTR_W'(i)) begin
          pop_data = entries[i];
        end
      end
    end
  end

endmodule
