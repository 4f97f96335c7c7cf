// ============================================================================
// ebl_reg_if.sv : register bus from the MMIO target
// ============================================================================

interface ebl_reg_if;
  import ebl_pkg::*;

  // One request is outstanding at a time.
  logic                  req_valid;
  logic                  req_ready;
  logic                  req_write;
  logic [    FUNC_W-1:0] req_func;
  logic [REG_ADDR_W-1:0] req_addr;
  logic [      DW_W-1:0] req_wdata;
  logic [      BE_W-1:0] req_be;
  logic                  rsp_valid;
  logic [      DW_W-1:0] rsp_rdata;
  logic                  rsp_err;

  modport host(
      output req_valid,
      output req_write,
      output req_func,
      output req_addr,
      output req_wdata,
      output req_be,
      input req_ready,
      input rsp_valid,
      input rsp_rdata,
      input rsp_err
  );

  modport dev(
      input req_valid,
      input req_write,
      input req_func,
      input req_addr,
      input req_wdata,
      input req_be,
      output req_ready,
      output rsp_valid,
      output rsp_rdata,
      output rsp_err
  );
endinterface
