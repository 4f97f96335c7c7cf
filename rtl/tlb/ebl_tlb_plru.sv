// ============================================================================
// ebl_tlb_plru.sv : tree pseudo-LRU for the TLB entries
// ============================================================================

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

  // Node n has children 2n and 2n+1 and the root is node 1. A set bit sends
  // the victim search into the upper half.
  localparam int NODES = ENTRIES;

  logic [NODES-1:1] tree;
  logic [NODES-1:1] tree_next;
  logic [IDX_W-1:0] leaf_bits;

  // Touch points path away
  function automatic logic [NODES-1:1] touch(input logic [NODES-1:1] bits,
                                             input logic [IDX_W-1:0] leaf);
    logic [NODES-1:1] result;
    int               node;
    result = bits;
    node   = 1;
    for (int level = 0; level < IDX_W; level++) begin
      result[node] = !leaf[IDX_W-1-level];
      node         = 2 * node + int'(leaf[IDX_W-1-level]);
    end
    return result;
  endfunction

  // Select stage hits, then install
  always_comb begin
    tree_next = tree;
    if (hit_valid) begin
      tree_next = touch(tree_next, hit_index);
    end
    if (fill_valid) begin
      tree_next = touch(tree_next, fill_index);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tree <= '0;
    end else begin
      tree <= tree_next;
    end
  end

  // Victim leaf
  always_comb begin
    leaf_bits = '0;
    for (int leaf = 0; leaf < ENTRIES; leaf++) begin
      int node;
      leaf_bits    = IDX_W'(leaf);
      victim[leaf] = 1'b1;
      node         = 1;
      for (int level = 0; level < IDX_W; level++) begin
        if (tree[node] != leaf_bits[IDX_W-1-level]) begin
          victim[leaf] = 1'b0;
        end
        node = 2 * node + int'(leaf_bits[IDX_W-1-level]);
      end
    end
  end

endmodule
