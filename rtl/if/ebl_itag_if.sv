// ============================================================================
// ebl_itag_if.sv : internal tag allocation
// ============================================================================

interface ebl_itag_if #(
    parameter int NF = 33
);
  import ebl_pkg::*;

  // allocation, the tag and its static context are ready with gnt. A
  // prefetch read may be granted only below the prefetch cap.
  logic                    req_valid;
  logic                    req_prefetch;
  logic [      FUNC_W-1:0] req_func;
  logic [        PA_W-1:0] req_addr;
  logic                    gnt;
  logic [       TAG_W-1:0] gnt_tag;

  // Tag given up by its user
  logic                    drop_valid;
  logic [       TAG_W-1:0] drop_tag;

  // functions at their internal tag cap and at their prefetch cap, with
  // quarantined tags counted, or held off by the pool reservation
  logic [          NF-1:0] func_full;
  logic [          NF-1:0] func_pf_full;

  // The transmit grant of a read is reported two cycles after it.
  logic                    tx_gnt_valid;
  logic [       TAG_W-1:0] tx_gnt_tag;

  // Bit i is set while tag NUM_TAGS + i is past its deadline or answered.
  // It is selected by the low bits of the tag, as NUM_TAGS is a multiple of
  // the pool. The user holds back a read on such a tag from the next cycle.
  logic [int_pool(NF)-1:0] due;

  modport user(
      output req_valid,
      output req_prefetch,
      output req_func,
      output req_addr,
      input gnt,
      input gnt_tag,
      output drop_valid,
      output drop_tag,
      input func_full,
      input func_pf_full,
      output tx_gnt_valid,
      output tx_gnt_tag,
      input due
  );

  modport mgr(
      input req_valid,
      input req_prefetch,
      input req_func,
      input req_addr,
      output gnt,
      output gnt_tag,
      input drop_valid,
      input drop_tag,
      output func_full,
      output func_pf_full,
      input tx_gnt_valid,
      input tx_gnt_tag,
      output due
  );
endinterface
