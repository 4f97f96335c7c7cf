// ============================================================================
// ebl_cover_walk.sv : cover points of invalidations racing walks
// ============================================================================

module ebl_cover_walk
  import ebl_pkg::*;
#(
    parameter int SLOTS = 12
) (
    input logic clk,
    input logic rst_n,

    input logic                   inv_valid,
    input ebl_inv_kind_e          inv_kind,
    input logic       [SLOTS-1:0] stale
);

  // A slot turns stale only while it walks a page in the invalidation's scope.
  covergroup cg_inv_race with function sample (ebl_inv_kind_e kind);
    kind_cp : coverpoint kind {
      bins pasid = {INV_PASID};
      bins range = {INV_RANGE};
      bins func  = {INV_FUNC};
    }
  endgroup

  cg_inv_race inv_race = new();

  always @(posedge clk) begin
    if (rst_n && inv_valid && (stale != '0)) begin
      inv_race.sample(inv_kind);
    end
  end

endmodule

bind ebl_walker_slots ebl_cover_walk #(
    .SLOTS(SLOTS)
) u_cover_walk (
    .clk      (clk),
    .rst_n    (rst_n),
    .inv_valid(inv.valid),
    .inv_kind (inv.kind),
    .stale    (stale)
);
