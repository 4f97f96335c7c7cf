// ============================================================================
// ebl_cover_itags.sv : cover points of the internal tag pool
// ============================================================================

module ebl_cover_itags (
    input logic clk,
    input logic rst_n,

    input logic [1:0] req_valid,
    input logic [1:0] busy,
    input logic [1:0] at_cap,
    input logic [1:0] held_off,
    input logic       found
);

  typedef enum logic [1:0] {
    POOL_EMPTY,
    POOL_FUNC_CAP,
    POOL_RESERVATION
  } pool_limit_e;

  covergroup cg_int_pool with function sample (pool_limit_e limit);
    limit_cp : coverpoint limit {
      bins pool_empty  = {POOL_EMPTY};
      bins func_cap    = {POOL_FUNC_CAP};
      bins reservation = {POOL_RESERVATION};
    }
  endgroup

  cg_int_pool int_pool = new();

  // a request held back by the reservation alone, below its cap
  always @(posedge clk) begin
    if (rst_n) begin
      if ((req_valid & ~busy) != '0 && !found) begin
        int_pool.sample(POOL_EMPTY);
      end
      if ((req_valid & ~busy & at_cap) != '0) begin
        int_pool.sample(POOL_FUNC_CAP);
      end
      if ((req_valid & ~busy & ~at_cap & held_off) != '0) begin
        int_pool.sample(POOL_RESERVATION);
      end
    end
  end

endmodule

bind ebl_dma_itags ebl_cover_itags u_cover_itags (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid),
    .busy     (busy),
    .at_cap   (at_cap),
    .held_off (held_off),
    .found    (found)
);
