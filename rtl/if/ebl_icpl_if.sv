// ============================================================================
// ebl_icpl_if.sv : internal read completion line
// ============================================================================

interface ebl_icpl_if;
  import ebl_pkg::*;

  logic                         valid;
  logic             [TAG_W-1:0] tag;
  ebl_icpl_status_e             status;
  logic             [SEG_W-1:0] data;

  modport src(output valid, output tag, output status, output data);

  modport dst(input valid, input tag, input status, input data);
endinterface
