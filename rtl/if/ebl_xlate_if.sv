// ============================================================================
// ebl_xlate_if.sv : translation requests and results
// ============================================================================

interface ebl_xlate_if #(
    parameter int NF = 33
);
  import ebl_pkg::*;

  // Lookup, never refused
  logic                                            req_valid;
  logic              [     DESC_W-1:0]             req_desc;
  logic              [     FUNC_W-1:0]             req_func;
  logic              [    PASID_W-1:0]             req_pasid;
  logic              [      VPN_W-1:0]             req_vpn;
  logic                                            req_write;

  // Lane 0 answers each lookup two cycles later, and lane 1 carries wakeups.
  logic              [XLATE_LANES-1:0]             rsp_valid;
  logic              [XLATE_LANES-1:0][DESC_W-1:0] rsp_desc;
  ebl_xlate_status_e [XLATE_LANES-1:0]             rsp_status;
  logic              [XLATE_LANES-1:0][ PFN_W-1:0] rsp_pfn;
  logic              [XLATE_LANES-1:0]             rsp_ns;
  ebl_fault_e        [XLATE_LANES-1:0]             rsp_fault;
  logic              [XLATE_LANES-1:0]             rsp_epoch;

  // A cancelled descriptor gets no result from the next cycle on.
  logic                                            cancel_valid;
  logic              [     DESC_W-1:0]             cancel_desc;

  // functions at their parked-miss cap
  logic              [         NF-1:0]             miss_full;

  modport req(
      output req_valid,
      output req_desc,
      output req_func,
      output req_pasid,
      output req_vpn,
      output req_write,
      input rsp_valid,
      input rsp_desc,
      input rsp_status,
      input rsp_pfn,
      input rsp_ns,
      input rsp_fault,
      input rsp_epoch,
      output cancel_valid,
      output cancel_desc,
      input miss_full
  );

  modport tlb(
      input req_valid,
      input req_desc,
      input req_func,
      input req_pasid,
      input req_vpn,
      input req_write,
      output rsp_valid,
      output rsp_desc,
      output rsp_status,
      output rsp_pfn,
      output rsp_ns,
      output rsp_fault,
      output rsp_epoch,
      input cancel_valid,
      input cancel_desc,
      output miss_full
  );
endinterface
