// ============================================================================
// ebl_irq_if.sv : interrupt request
// ============================================================================

interface ebl_irq_if;
  import ebl_pkg::*;

  logic              valid;
  logic              ready;
  logic [FUNC_W-1:0] func;
  logic [ VEC_W-1:0] vector;

  modport src(output valid, output func, output vector, input ready);

  modport dst(input valid, input func, input vector, output ready);
endinterface
