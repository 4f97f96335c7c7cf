// ============================================================================
// ebl_cover_credit.sv : cover points of the transmit credit gates
// ============================================================================

module ebl_cover_credit
  import ebl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [FC_CLASSES-1:0] gate_one,
    input logic [FC_CLASSES-1:0] gate_two
);

  // A class at the one-TLP limit has room for one largest TLP but not two.
  covergroup cg_credit with function sample (ebl_fc_class_e fc_class);
    class_cp : coverpoint fc_class {
      bins posted     = {FC_POSTED};
      bins nonposted  = {FC_NONPOSTED};
      bins completion = {FC_COMPLETION};
    }
  endgroup

  cg_credit one_tlp_limit = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < FC_CLASSES; c++) begin
        if (gate_one[c] && !gate_two[c]) begin
          one_tlp_limit.sample(ebl_fc_class_e'(c));
        end
      end
    end
  end

endmodule

bind ebl_tx_credit ebl_cover_credit u_cover_credit (
    .clk     (clk),
    .rst_n   (rst_n),
    .gate_one(gate_one),
    .gate_two(gate_two)
);
