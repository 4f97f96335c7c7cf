// ============================================================================
// ebl_cover_mmio.sv : cover points of the window reads
// ============================================================================

module ebl_cover_mmio
  import ebl_pkg::*;
#(
    parameter int SLOTS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic       r_valid,
    input logic [1:0] r_resp,

    input logic [SLOTS-1:0] slot_expire,
    input logic [SLOTS-1:0] slot_r_hit,
    input logic [SLOTS-1:0] slot_quiesced
);

  // no R response in this sample
  localparam logic [2:0] NO_RESP = 3'b100;

  // A slot that expires with no R and no reset is answered CA.
  covergroup cg_window with function sample (logic [2:0] resp, logic timed);
    resp_cp : coverpoint resp {
      bins okay   = {{1'b0, AXI_OKAY}};
      bins slverr = {{1'b0, AXI_SLVERR}};
      bins decerr = {{1'b0, AXI_DECERR}};
    }
    outcome_cp : coverpoint timed {
      bins timeout = {1'b1};
    }
  endgroup

  cg_window window = new();

  always @(posedge clk) begin
    if (rst_n && r_valid) begin
      window.sample({1'b0, r_resp}, 1'b0);
    end
    if (rst_n && (slot_expire & ~slot_r_hit & ~slot_quiesced) != '0) begin
      window.sample(NO_RESP, 1'b1);
    end
  end

endmodule

bind ebl_mmio_win ebl_cover_mmio #(
    .SLOTS(SLOTS)
) u_cover_mmio (
    .clk          (clk),
    .rst_n        (rst_n),
    .r_valid      (r_valid),
    .r_resp       (r_resp),
    .slot_expire  (slot_expire),
    .slot_r_hit   (slot_r_hit),
    .slot_quiesced(slot_quiesced)
);
