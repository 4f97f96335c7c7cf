// ============================================================================
// ebl_dma_tags_chk.sv : assertions of the internal tag pool
// ============================================================================

module ebl_dma_tags_chk
  import ebl_pkg::*;
#(
    parameter int NF     = 33,
    parameter int ITAGS  = int_pool(NF),
    parameter int ICNT_W = $clog2(INT_TAG_CAP + 1),
    parameter int POOL_W = $clog2(ITAGS + 1),
    parameter int FCNT_W = $clog2(NF + 1)
) (
    input logic clk,
    input logic rst_n,

    // take and grant
    input logic              take,
    input logic              take_free,
    input logic              take_in_lane,
    input logic              take_prefetch,
    input logic [ICNT_W-1:0] take_held,
    input logic [       1:0] req_valid,
    input logic [       1:0] gnt,
    input logic              gnt_live,

    // counts
    input logic [    NF-1:0][ICNT_W-1:0] int_used,
    input logic [POOL_W-1:0]             free_count,
    input logic [FCNT_W-1:0]             empty_funcs
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Take and grant
  // ==========================================================================

  // a tag is taken only from the free pool, never live or quarantined
  a_take_free :
  assert property (take |-> take_free && !take_in_lane)
  else $error("internal tag taken while live or quarantined");

  // caps, counted with quarantined tags
  a_take_cap :
  assert property (take |-> take_held < ICNT_W'(INT_TAG_CAP))
  else $error("internal tag taken at the function cap");
  a_take_pf_cap :
  assert property (take && take_prefetch |-> take_held < ICNT_W'(INT_TAG_PF_CAP))
  else $error("prefetch tag taken at the prefetch cap");

  // a grant goes only to a raised request, with a tag that is still its own
  for (genvar u = 0; u < 2; u++) begin : g_user
    a_gnt_raised :
    assert property (gnt[u] |-> req_valid[u])
    else $error("internal grant to a withdrawn request");
    a_gnt_one :
    assert property (gnt[u] |=> !gnt[u])
    else $error("internal grant twice in a row");
  end
  a_gnt_live :
  assert property (|gnt |-> gnt_live)
  else $error("internal tag granted after it left its owner");

  // ==========================================================================
  // Counts and reservation
  // ==========================================================================

  for (genvar f = 0; f < NF; f++) begin : g_func
    a_cap :
    assert property (int_used[f] <= ICNT_W'(INT_TAG_CAP))
    else $error("function %0d holds more than the internal cap", f);
  end

  // one free tag is kept for every function that holds none
  a_reserve :
  assert property (32'(free_count) >= 32'(empty_funcs))
  else $error("free internal tags below the functions that hold none");
  a_pool :
  assert property (32'(free_count) <= ITAGS)
  else $error("free internal tag count above the pool");

endmodule

bind ebl_dma_tags ebl_dma_tags_chk #(
    .NF   (NF),
    .ITAGS(ITAGS)
) u_tags_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .take         (int_take),
    .take_free    (int_free[int_index]),
    .take_in_lane (retire_lane[ti(int_tag)]),
    .take_prefetch(int_req_prefetch[u_itags.user]),
    .take_held    (int_used[fi(int_take_func)]),
    .req_valid    (int_req_valid),
    .gnt          (int_gnt),
    .gnt_live     (state[ti(int_gnt_tag)] == TS_SENT && !retired[ti(int_gnt_tag)]),
    .int_used     (int_used),
    .free_count   (u_itags.free_count),
    .empty_funcs  (u_itags.empty_funcs)
);
