// ============================================================================
// ebl_cover_tags.sv : cover points of the tag pool and quarantine
// ============================================================================

module ebl_cover_tags
  import ebl_pkg::*;
#(
    parameter int TAGS = 576
) (
    input logic clk,
    input logic rst_n,

    input logic             qexit_found,
    input logic [TAG_W-1:0] qexit_tag,
    input logic [ TAGS-1:0] held,

    input logic [1:0] int_req_valid,
    input logic [1:0] int_busy,
    input logic [1:0] int_at_cap,
    input logic       int_found
);

  // ==========================================================================
  // Quarantine end
  // ==========================================================================

  // A held tag leaves when its retire has passed, which is not a quarantine.
  covergroup cg_quarantine with function sample (logic timed);
    end_cp : coverpoint timed {
      bins by_time = {1'b1};
    }
  endgroup

  cg_quarantine quarantine = new();

  always @(posedge clk) begin
    if (rst_n && qexit_found && !held[qexit_tag]) begin
      quarantine.sample(1'b1);
    end
  end

  // ==========================================================================
  // Internal tag pool
  // ==========================================================================

  typedef enum logic [1:0] {
    POOL_EMPTY,
    POOL_FUNC_CAP
  } pool_limit_e;

  covergroup cg_int_pool with function sample (pool_limit_e limit);
    limit_cp : coverpoint limit {
      bins pool_empty = {POOL_EMPTY};
      bins func_cap   = {POOL_FUNC_CAP};
    }
  endgroup

  cg_int_pool int_pool = new();

  always @(posedge clk) begin
    if (rst_n) begin
      if ((int_req_valid & ~int_busy) != '0 && !int_found) begin
        int_pool.sample(POOL_EMPTY);
      end
      if ((int_req_valid & ~int_busy & int_at_cap) != '0) begin
        int_pool.sample(POOL_FUNC_CAP);
      end
    end
  end

endmodule

bind ebl_dma_tags ebl_cover_tags #(
    .TAGS(TAGS)
) u_cover_tags (
    .clk          (clk),
    .rst_n        (rst_n),
    .qexit_found  (qexit_found),
    .qexit_tag    (qexit_tag),
    .held         (held),
    .int_req_valid(int_req_valid),
    .int_busy     (int_busy),
    .int_at_cap   (int_at_cap),
    .int_found    (int_found)
);
