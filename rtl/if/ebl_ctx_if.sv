// ============================================================================
// ebl_ctx_if.sv : context cache lookup and install
// ============================================================================

interface ebl_ctx_if;
  import ebl_pkg::*;

  // lookup answered two cycles later
  logic                   lookup_valid;
  logic [     FUNC_W-1:0] lookup_func;
  logic [    PASID_W-1:0] lookup_pasid;
  logic                   rsp_valid;
  logic                   rsp_hit;
  logic [CTX_ENTRY_W-1:0] rsp_entry;

  logic                   install_valid;
  logic [     FUNC_W-1:0] install_func;
  logic [    PASID_W-1:0] install_pasid;
  logic [CTX_ENTRY_W-1:0] install_entry;

  modport walker(
      output lookup_valid,
      output lookup_func,
      output lookup_pasid,
      input rsp_valid,
      input rsp_hit,
      input rsp_entry,
      output install_valid,
      output install_func,
      output install_pasid,
      output install_entry
  );

  modport cache(
      input lookup_valid,
      input lookup_func,
      input lookup_pasid,
      output rsp_valid,
      output rsp_hit,
      output rsp_entry,
      input install_valid,
      input install_func,
      input install_pasid,
      input install_entry
  );
endinterface
