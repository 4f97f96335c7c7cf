// ============================================================================
// ebl_inv_if.sv : invalidation broadcast
// ============================================================================

interface ebl_inv_if #(
    parameter int NF = 33
);
  import ebl_pkg::*;

  // Every cache applies the broadcast in the cycle it is valid.
  logic                            valid;
  ebl_inv_kind_e                   kind;
  logic          [     FUNC_W-1:0] func;
  logic          [    PASID_W-1:0] pasid;
  logic          [      VPN_W-1:0] vpn;
  logic          [INV_ORDER_W-1:0] order;

  // Current epoch per function
  logic          [         NF-1:0] epoch;

  modport src(
      output valid,
      output kind,
      output func,
      output pasid,
      output vpn,
      output order,
      output epoch
  );

  modport dst(
      input valid,
      input kind,
      input func,
      input pasid,
      input vpn,
      input order,
      input epoch
  );
endinterface
