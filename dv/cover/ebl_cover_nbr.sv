// ============================================================================
// ebl_cover_nbr.sv : cover points of the neighbour install queue
// ============================================================================

module ebl_cover_nbr
  import ebl_pkg::*;
#(
    parameter int LINES = NEIGHBOUR_LINES
) (
    input logic clk,
    input logic rst_n,

    input logic                          inv_valid,
    input logic [ FUNC_W-1:0]            inv_func,
    input logic [  LINES-1:0]            live,
    input logic [  LINES-1:0][FUNC_W-1:0] func_q
);

  // A queued entry of the invalidated function loses its installs.
  covergroup cg_neighbour with function sample (logic epoch_change);
    drop_cp : coverpoint epoch_change {
      bins epoch_change = {1'b1};
    }
  endgroup

  cg_neighbour neighbour = new();

  always @(posedge clk) begin
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < LINES; i++) begin
      if (live[i] && func_q[i] == inv_func) begin
        hit = 1'b1;
      end
    end
    if (rst_n && inv_valid && hit) begin
      neighbour.sample(1'b1);
    end
  end

endmodule

bind ebl_walker_neighbour ebl_cover_nbr #(
    .LINES(LINES)
) u_cover_nbr (
    .clk      (clk),
    .rst_n    (rst_n),
    .inv_valid(inv.valid),
    .inv_func (inv.func),
    .live     (live),
    .func_q   (func_q)
);
