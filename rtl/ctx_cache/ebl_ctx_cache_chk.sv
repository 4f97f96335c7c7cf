// ============================================================================
// ebl_ctx_cache_chk.sv : context cache assertions
// ============================================================================

module ebl_ctx_cache_chk
  import ebl_pkg::*;
#(
    parameter int NF = 33
) (
    input logic clk,
    input logic rst_n,

    input logic [NF-1:0] quiesce,
    input logic [NF-1:0] flr_ack,

    input logic               lookup_valid,
    input logic               rsp_valid,
    input logic               install_valid,
    input logic [ FUNC_W-1:0] install_func,
    input logic [PASID_W-1:0] install_pasid,

    input logic                        inv_valid,
    input ebl_inv_kind_e               inv_kind,
    input logic          [ FUNC_W-1:0] inv_func,
    input logic          [PASID_W-1:0] inv_pasid,

    input logic [CTX_ENTRIES-1:0]              entry_valid,
    input logic [CTX_ENTRIES-1:0][ FUNC_W-1:0] entry_func,
    input logic [CTX_ENTRIES-1:0][PASID_W-1:0] entry_pasid
);

  // Failure count
  int                              failures = 0;

  logic          [CTX_ENTRIES-1:0] same_key;
  logic          [CTX_ENTRIES-1:0] in_scope;
  logic          [CTX_ENTRIES-1:0] acked_left;
  logic                            inv_valid_q;
  ebl_inv_kind_e                   inv_kind_q;
  logic          [     FUNC_W-1:0] inv_func_q;
  logic          [    PASID_W-1:0] inv_pasid_q;

  function automatic void failed(string name);
    failures++;
    $error("%m: %s", name);
  endfunction

  always_ff @(posedge clk) begin
    inv_valid_q <= rst_n && inv_valid && inv_kind != INV_RANGE;
    inv_kind_q  <= inv_kind;
    inv_func_q  <= inv_func;
    inv_pasid_q <= inv_pasid;
  end

  // Written entry unique
  always_comb begin
    for (int i = 0; i < CTX_ENTRIES; i++) begin
      same_key[i] = 1'b0;
      for (int j = i + 1; j < CTX_ENTRIES; j++) begin
        if (entry_valid[i] && entry_valid[j] && entry_func[i] == entry_func[j]
            && entry_pasid[i] == entry_pasid[j]) begin
          same_key[i] = 1'b1;
        end
      end
      in_scope[i] = inv_valid_q && entry_valid[i] && entry_func[i] == inv_func_q
          && (inv_kind_q == INV_FUNC || entry_pasid[i] == inv_pasid_q);
      acked_left[i] = 1'b0;
      for (int f = 0; f < NF; f++) begin
        if (entry_valid[i] && flr_ack[f] && entry_func[i] == FUNC_W'(f)) begin
          acked_left[i] = 1'b1;
        end
      end
    end
  end

  a_unique_key :
  assert property (@(posedge clk) disable iff (!rst_n) same_key == '0)
  else failed("a_unique_key");

  a_answer_latency :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> ##2 rsp_valid)
  else failed("a_answer_latency");

  a_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(lookup_valid, 2))
  else failed("a_answer_requested");

  // Invalidation clears its scope
  a_inv_clears :
  assert property (@(posedge clk) disable iff (!rst_n) in_scope == '0)
  else failed("a_inv_clears");

  a_reset_clean :
  assert property (@(posedge clk) disable iff (!rst_n) acked_left == '0)
  else failed("a_reset_clean");

  for (genvar f = 0; f < NF; f++) begin : g_func
    a_ack_quiesce :
    assert property (@(posedge clk) disable iff (!rst_n) flr_ack[f] |-> quiesce[f])
    else failed("a_ack_quiesce");
  end

  a_install_known :
  assert property (@(posedge clk) disable iff (!rst_n) install_valid
      |-> !$isunknown({install_func, install_pasid}))
  else failed("a_install_known");

endmodule

bind ebl_ctx_cache ebl_ctx_cache_chk #(
    .NF(NF)
) u_ctx_cache_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .quiesce      (func.quiesce),
    .flr_ack      (flr_ack),
    .lookup_valid (ctx.lookup_valid),
    .rsp_valid    (ctx.rsp_valid),
    .install_valid(ctx.install_valid),
    .install_func (ctx.install_func),
    .install_pasid(ctx.install_pasid),
    .inv_valid    (inv.valid),
    .inv_kind     (inv.kind),
    .inv_func     (inv.func),
    .inv_pasid    (inv.pasid),
    .entry_valid  (valid_q),
    .entry_func   (func_q),
    .entry_pasid  (pasid_q)
);
