// ============================================================================
// ebl_fault_if.sv : translation fault reports
// ============================================================================

interface ebl_fault_if;
  import ebl_pkg::*;

  logic                     valid;
  logic                     ready;
  logic       [ FUNC_W-1:0] func;
  logic       [PASID_W-1:0] pasid;
  logic       [   VA_W-1:0] va;
  ebl_fault_e               code;
  logic                     write;

  modport src(
      output valid,
      output func,
      output pasid,
      output va,
      output code,
      output write,
      input ready
  );

  modport dst(
      input valid,
      input func,
      input pasid,
      input va,
      input code,
      input write,
      output ready
  );
endinterface
