// ============================================================================
// ebl_cpl_lane_if.sv : completion pieces from the parser
// ============================================================================

interface ebl_cpl_lane_if;
  import ebl_pkg::*;

  // Header fields are repeated on every piece of a completion.
  logic         [SEGS-1:0]                   valid;
  logic                                      ready;
  logic         [SEGS-1:0]                   first;
  logic         [SEGS-1:0]                   last;
  logic         [SEGS-1:0]                   malformed;
  logic         [SEGS-1:0][LANE_PIECE_W-1:0] piece;
  logic         [SEGS-1:0][     DWIDX_W-1:0] last_dw;
  ebl_cpl_hdr_t [SEGS-1:0]                   hdr;
  logic         [SEGS-1:0][       HDR_W-1:0] raw_hdr;
  logic         [SEGS-1:0][       SEG_W-1:0] data;

  modport src(
      output valid,
      output first,
      output last,
      output malformed,
      output piece,
      output last_dw,
      output hdr,
      output raw_hdr,
      output data,
      input ready
  );

  modport dst(
      input valid,
      input first,
      input last,
      input malformed,
      input piece,
      input last_dw,
      input hdr,
      input raw_hdr,
      input data,
      output ready
  );
endinterface
