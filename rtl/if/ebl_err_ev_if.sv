// ============================================================================
// ebl_err_ev_if.sv : error event into the error logger
// ============================================================================

interface ebl_err_ev_if;
  import ebl_pkg::*;

  // The logger never stalls, and counts an event it cannot queue as lost.
  logic                       valid;
  logic          [FUNC_W-1:0] func;
  ebl_err_code_e              code;
  logic          [ HDR_W-1:0] hdr;

  modport src(output valid, output func, output code, output hdr);

  modport dst(input valid, input func, input code, input hdr);
endinterface
