// ============================================================================
// ebl_fc_if.sv : controller credit limits
// ============================================================================

interface ebl_fc_if;
  import ebl_pkg::*;

  // Credit limits per class
  logic [FC_CLASSES-1:0][ FC_HDR_W-1:0] hdr_limit;
  logic [FC_CLASSES-1:0][FC_DATA_W-1:0] data_limit;
  logic [FC_CLASSES-1:0]                hdr_inf;
  logic [FC_CLASSES-1:0]                data_inf;

  modport ctl(output hdr_limit, output data_limit, output hdr_inf, output data_inf);

  modport arb(input hdr_limit, input data_limit, input hdr_inf, input data_inf);
endinterface
