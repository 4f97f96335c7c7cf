// ============================================================================
// ebl_hreq_if.sv : host request from the link
// ============================================================================

interface ebl_hreq_if;
  import ebl_pkg::*;

  logic                           valid;
  logic                           ready;
  ebl_hreq_kind_e                 kind;
  ebl_req_hdr_t                   hdr;
  logic           [    HDR_W-1:0] raw_hdr;
  logic           [   FUNC_W-1:0] func;
  logic           [    BAR_W-1:0] bar;
  logic           [MM_DATA_W-1:0] data;
  // Function manager fields
  ebl_region_e                    region;
  logic           [   BAR0_W-1:0] offset;
  // Non-posted queue space
  logic                           np_ready;

  modport src(
      output valid,
      output kind,
      output hdr,
      output raw_hdr,
      output func,
      output bar,
      output data,
      output region,
      output offset,
      input ready,
      input np_ready
  );

  modport dst(
      input valid,
      input kind,
      input hdr,
      input raw_hdr,
      input func,
      input bar,
      input data,
      input region,
      input offset,
      output ready,
      output np_ready
  );
endinterface
