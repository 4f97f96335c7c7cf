// ============================================================================
// ebl_tag_issue_if.sv : read tags accepted by the controller
// ============================================================================

interface ebl_tag_issue_if;
  import ebl_pkg::*;

  logic [SEGS-1:0]            valid;
  logic [SEGS-1:0]            drop;
  logic [SEGS-1:0][TAG_W-1:0] tag;

  modport arb(output valid, output drop, output tag);

  modport mgr(input valid, input drop, input tag);
endinterface
