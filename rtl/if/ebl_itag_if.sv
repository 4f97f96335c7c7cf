// ============================================================================
// ebl_itag_if.sv : internal tag allocation
// ============================================================================

interface ebl_itag_if #(
    parameter int NF = 33
);
  import ebl_pkg::*;

  // allocation, the tag and its static context are ready with gnt
  logic              req_valid;
  logic [FUNC_W-1:0] req_func;
  logic [  PA_W-1:0] req_addr;
  logic              gnt;
  logic [ TAG_W-1:0] gnt_tag;

  // the user gives up a tag whose result it no longer wants
  logic              drop_valid;
  logic [ TAG_W-1:0] drop_tag;

  // functions at their internal tag cap, quarantined tags counted
  logic [    NF-1:0] func_full;

  modport user(
      output req_valid,
      output req_func,
      output req_addr,
      input gnt,
      input gnt_tag,
      output drop_valid,
      output drop_tag,
      input func_full
  );

  modport mgr(
      input req_valid,
      input req_func,
      input req_addr,
      output gnt,
      output gnt_tag,
      input drop_valid,
      input drop_tag,
      output func_full
  );
endinterface
