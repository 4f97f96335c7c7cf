// ============================================================================
// ebl_tlb_plru_any.sv : any-victim stand-in for the TLB replacement
// ============================================================================

// The proofs of the TLB read this module in place of the pseudo-LRU tree.
// The victim is any one entry, chosen by the harness each cycle, which
// covers every choice the tree can make.
module ebl_tlb_plru #(
    parameter int ENTRIES = 64,
    parameter int IDX_W   = $clog2(ENTRIES)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               hit_valid,
    input  logic [  IDX_W-1:0] hit_index,
    input  logic               fill_valid,
    input  logic [  IDX_W-1:0] fill_index,
    output logic [ENTRIES-1:0] victim
);

  assign victim = ebl_tlb_formal.victim_choice;

endmodule
