// ============================================================================
// ebl_ctx_cache_flat.sv : flat-port shell of the context cache for proofs
// ============================================================================

module ebl_ctx_cache_flat
  import ebl_pkg::*;
#(
    parameter int NF = 2
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               link_up,
    input  logic [     NF-1:0] bme,
    input  logic [     NF-1:0] quiesce,
    input  logic               lookup_valid,
    input  logic [ FUNC_W-1:0] lookup_func,
    input  logic [PASID_W-1:0] lookup_pasid,
    output logic               rsp_valid,
    output logic               rsp_hit,
    output logic [       63:0] rsp_entry,
    input  logic               install_valid,
    input  logic [ FUNC_W-1:0] install_func,
    input  logic [PASID_W-1:0] install_pasid,
    input  logic [       63:0] install_entry,
    input  logic               inv_valid,
    input  logic [        1:0] inv_kind,
    input  logic [ FUNC_W-1:0] inv_func,
    input  logic [PASID_W-1:0] inv_pasid,
    input  logic [  VPN_W-1:0] inv_vpn,
    input  logic [        5:0] inv_order,
    input  logic [     NF-1:0] inv_epoch,
    output logic [     NF-1:0] flr_ack
);
  ebl_func_if #(.NF(NF)) func ();
  ebl_ctx_if ctx ();
  ebl_inv_if #(.NF(NF)) inv ();
  assign func.link_up = link_up;
  assign func.bme = bme;
  assign func.mps = '0;
  assign func.mrrs = '0;
  assign func.msix_en = '0;
  assign func.msix_mask = '0;
  assign func.rid = '0;
  assign func.quiesce = quiesce;
  assign ctx.lookup_valid = lookup_valid;
  assign ctx.lookup_func = lookup_func;
  assign ctx.lookup_pasid = lookup_pasid;
  assign rsp_valid = ctx.rsp_valid;
  assign rsp_hit = ctx.rsp_hit;
  assign rsp_entry = ctx.rsp_entry;
  assign ctx.install_valid = install_valid;
  assign ctx.install_func = install_func;
  assign ctx.install_pasid = install_pasid;
  assign ctx.install_entry = install_entry;
  assign inv.valid = inv_valid;
  assign inv.kind = ebl_inv_kind_e'(inv_kind);
  assign inv.func = inv_func;
  assign inv.pasid = inv_pasid;
  assign inv.vpn = inv_vpn;
  assign inv.order = inv_order;
  assign inv.epoch = inv_epoch;
  ebl_ctx_cache #(
      .NF(NF)
  ) u_cache (
      .clk,
      .rst_n,
      .func(func.unit),
      .flr_ack,
      .ctx (ctx.cache),
      .inv (inv.dst)
  );
endmodule
