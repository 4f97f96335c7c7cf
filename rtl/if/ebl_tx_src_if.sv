// ============================================================================
// ebl_tx_src_if.sv : TLP source at the transmit arbiter
// ============================================================================

interface ebl_tx_src_if #(
    parameter int NF = 33
);
  import ebl_pkg::*;

  // Head ready and grant
  logic [      NF-1:0]               rdy;
  logic                              gnt;
  logic [  FUNC_W-1:0]               gnt_func;

  // request, in grant order
  logic                              req_valid;
  logic                              req_ready;
  logic                              req_write;
  logic [  FUNC_W-1:0]               req_func;
  logic [    PA_W-1:0]               req_addr;
  logic [   LEN_W-1:0]               req_len;
  logic [    BE_W-1:0]               req_first_be;
  logic [    BE_W-1:0]               req_last_be;
  logic [   TAG_W-1:0]               req_tag;
  logic                              req_ns;
  logic [COOKIE_W-1:0]               req_cookie;

  // Write payload lines
  logic                              data_valid;
  logic                              data_ready;
  logic [  BEAT_W-1:0]               data;
  logic                              data_last;

  // Header taken or dropped
  logic [    SEGS-1:0]               done;
  logic [    SEGS-1:0]               done_lost;
  logic [    SEGS-1:0][COOKIE_W-1:0] done_cookie;

  modport src(
      output rdy,
      input gnt,
      input gnt_func,
      output req_valid,
      input req_ready,
      output req_write,
      output req_func,
      output req_addr,
      output req_len,
      output req_first_be,
      output req_last_be,
      output req_tag,
      output req_ns,
      output req_cookie,
      output data_valid,
      input data_ready,
      output data,
      output data_last,
      input done,
      input done_lost,
      input done_cookie
  );

  modport arb(
      input rdy,
      output gnt,
      output gnt_func,
      input req_valid,
      output req_ready,
      input req_write,
      input req_func,
      input req_addr,
      input req_len,
      input req_first_be,
      input req_last_be,
      input req_tag,
      input req_ns,
      input req_cookie,
      input data_valid,
      output data_ready,
      input data,
      input data_last,
      output done,
      output done_lost,
      output done_cookie
  );
endinterface
