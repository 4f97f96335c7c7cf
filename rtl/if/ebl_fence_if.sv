// ============================================================================
// ebl_fence_if.sv : translated requests in flight per epoch
// ============================================================================

interface ebl_fence_if #(
    parameter int NF = 33
);
  import ebl_pkg::*;

  // Set when no request of the old epoch is in flight.
  logic [NF-1:0] noncur_idle;

  modport dma(output noncur_idle);

  modport inval(input noncur_idle);
endinterface
