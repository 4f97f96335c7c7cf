// ============================================================================
// ebl_cover_tagreq.sv : cover points of walker tag request withdrawals
// ============================================================================

module ebl_cover_tagreq (
    input logic clk,
    input logic rst_n,

    input logic withdraw,
    input logic prefetch,
    input logic func_full,
    input logic func_pf_full,
    input logic in_reset
);

  covergroup cg_tag_withdraw with function sample (logic below_cap);
    cap_cp : coverpoint below_cap {bins prefetch_cap = {1'b1};}
  endgroup

  cg_tag_withdraw tag_withdraw = new();

  // A prefetch request withdrawn while its function is below the tag cap
  // shows the prefetch cap alone.
  always @(posedge clk) begin
    if (rst_n && withdraw && !in_reset && prefetch && func_pf_full && !func_full) begin
      tag_withdraw.sample(1'b1);
    end
  end

endmodule

bind ebl_walker_reader ebl_cover_tagreq u_cover_tagreq (
    .clk         (clk),
    .rst_n       (rst_n),
    .withdraw    (withdraw),
    .prefetch    (!demand_mask[ask_slot_q]),
    .func_full   (itag.func_full[ask_func]),
    .func_pf_full(itag.func_pf_full[ask_func]),
    .in_reset    (ask_halted || quiesce[ask_func])
);
