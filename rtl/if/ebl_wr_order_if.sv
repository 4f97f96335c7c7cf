// ============================================================================
// ebl_wr_order_if.sv : per-function write counters for ordering
// ============================================================================

interface ebl_wr_order_if #(
    parameter int NF = 33
);
  import ebl_pkg::*;

  localparam int CNT_W = 16;

  // Accepted and retired writes
  logic [NF-1:0][CNT_W-1:0] accepted;
  logic [NF-1:0][CNT_W-1:0] retired;

  modport dma(output accepted, output retired);

  modport gate(input accepted, input retired);
endinterface
