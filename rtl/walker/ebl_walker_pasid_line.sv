// ============================================================================
// ebl_walker_pasid_line.sv : PASID-table line address of a walk
// ============================================================================

module ebl_walker_pasid_line
  import ebl_pkg::*;
  import ebl_walker_pkg::*;
#(
    parameter int NF         = 33,
    parameter int SLOTS      = 12,
    parameter int SLOT_IDX_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // requesting slots
    input  logic [     SLOTS-1:0]              want,
    input  logic [     SLOTS-1:0][ FUNC_W-1:0] slot_func,
    input  logic [     SLOTS-1:0][PASID_W-1:0] slot_pasid,
    output logic                               pick_valid,
    output logic [SLOT_IDX_W-1:0]              pick_index,

    input logic [NF-1:0][PA_W-PAGE_SHIFT-1:0] pasid_base,

    // line of the previous pick
    output logic                    line_valid,
    output logic [  SLOT_IDX_W-1:0] line_slot,
    output logic [TABLE_LINE_W-1:0] line
);

  logic [PA_W-PAGE_SHIFT-1:0] base_q;
  logic [        PASID_W-4:0] offset_q;
  logic [         FUNC_W-1:0] pick_func;
  logic [        PASID_W-4:0] pick_pasid;
  logic [PA_W-PAGE_SHIFT-1:0] pick_base;

  // Grant index only
  /* verilator lint_off PINCONNECTEMPTY */
  ebl_rr_arb #(
      .N(SLOTS)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (want),
      .advance  (pick_valid),
      .gnt      (),
      .gnt_valid(pick_valid),
      .gnt_idx  (pick_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    pick_func  = '0;
    pick_pasid = '0;
    pick_base  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (pick_index == SLOT_IDX_W'(s)) begin
        pick_func  = slot_func[s];
        pick_pasid = slot_pasid[s][PASID_W-1:3];
      end
    end
    for (int f = 0; f < NF; f++) begin
      if (pick_func == FUNC_W'(f)) begin
        pick_base = pasid_base[f];
      end
    end
  end

  // Register ahead of 58-bit add
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= 1'b0;
    end else begin
      line_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      line_slot <= pick_index;
      base_q    <= pick_base;
      offset_q  <= pick_pasid;
    end
  end

  assign line = {base_q, BLK_SHIFT'(0)} + TABLE_LINE_W'(offset_q);

endmodule
