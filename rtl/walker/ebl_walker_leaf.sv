// ============================================================================
// ebl_walker_leaf.sv : buffer of the last level 1 table lines
// ============================================================================

module ebl_walker_leaf
  import ebl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // the line that holds the PTE of one page
    input  logic [ FUNC_W-1:0] lookup_func,
    input  logic [PASID_W-1:0] lookup_pasid,
    input  logic [  VPN_W-1:0] lookup_vpn,
    output logic               hit,
    output logic [       63:0] hit_pte,

    // a line read from a level 1 table, PTEs unchecked
    input logic               install_valid,
    input logic [ FUNC_W-1:0] install_func,
    input logic [PASID_W-1:0] install_pasid,
    input logic [  VPN_W-4:0] install_line_number,
    input logic [  SEG_W-1:0] install_line,

          ebl_inv_if.dst              inv,
    input logic                       clear_valid,
    input logic          [FUNC_W-1:0] clear_func
);

  localparam int LINE_W = VPN_W - 3;
  localparam int PTES = SEG_W / 64;

  logic [LEAF_LINES-1:0]              valid_q;
  logic [LEAF_LINES-1:0][ FUNC_W-1:0] func_q;
  logic [LEAF_LINES-1:0][PASID_W-1:0] pasid_q;
  logic [LEAF_LINES-1:0][ LINE_W-1:0] line_q;
  logic [LEAF_LINES-1:0][  SEG_W-1:0] data_q;

  logic [LEAF_LINES-1:0]              lookup_hit;
  logic [     SEG_W-1:0]              hit_line;
  logic [LEAF_LINES-1:0]              inv_hit;
  logic [LEAF_LINES-1:0]              same_key;
  logic [LEAF_LINES-1:0]              target;
  logic                               install_covered;
  logic                               install_do;
  logic [    LINE_W-1:0]              range_mask;

  // ==========================================================================
  // Lookup
  // ==========================================================================

  always_comb begin
    hit_line = '0;
    for (int i = 0; i < LEAF_LINES; i++) begin
      lookup_hit[i] = valid_q[i] && func_q[i] == lookup_func && pasid_q[i] == lookup_pasid
          && line_q[i] == lookup_vpn[VPN_W-1:3];
      if (lookup_hit[i]) begin
        hit_line = hit_line | data_q[i];
      end
    end
  end

  assign hit = |lookup_hit;

  always_comb begin
    hit_pte = '0;
    for (int p = 0; p < PTES; p++) begin
      if (lookup_vpn[2:0] == 3'(p)) begin
        hit_pte = hit_line[64*p+:64];
      end
    end
  end

  // ==========================================================================
  // Invalidation, a line covers eight pages
  // ==========================================================================

  // range mask over the line number, bit i standing for page number bit i+3
  always_comb begin
    for (int i = 0; i < LINE_W; i++) begin
      range_mask[i] = (i + 3) >= int'(inv.order);
    end
  end

  always_comb begin
    for (int i = 0; i < LEAF_LINES; i++) begin
      inv_hit[i] = inv.valid && func_q[i] == inv.func;
      if (inv.kind == INV_PASID) begin
        inv_hit[i] = inv_hit[i] && pasid_q[i] == inv.pasid;
      end else if (inv.kind == INV_RANGE) begin
        inv_hit[i] = inv_hit[i] && pasid_q[i] == inv.pasid
            && ((line_q[i] ^ inv.vpn[VPN_W-1:3]) & range_mask) == '0;
      end
      inv_hit[i] = inv_hit[i] || (clear_valid && func_q[i] == clear_func);
    end
  end

  // ==========================================================================
  // Install
  // ==========================================================================

  always_comb begin
    install_covered = inv.valid && install_func == inv.func;
    if (inv.kind == INV_PASID) begin
      install_covered = install_covered && install_pasid == inv.pasid;
    end else if (inv.kind == INV_RANGE) begin
      install_covered = install_covered && install_pasid == inv.pasid
          && ((install_line_number ^ inv.vpn[VPN_W-1:3]) & range_mask) == '0;
    end
  end

  assign install_do = install_valid && !install_covered
      && !(clear_valid && install_func == clear_func);

  always_comb begin
    for (int i = 0; i < LEAF_LINES; i++) begin
      same_key[i] = valid_q[i] && func_q[i] == install_func && pasid_q[i] == install_pasid
          && line_q[i] == install_line_number;
    end
  end

  ebl_fill_slots #(
      .N(LEAF_LINES)
  ) u_fill (
      .clk     (clk),
      .rst_n   (rst_n),
      .install (install_do),
      .same_key(same_key),
      .drop    (inv_hit),
      .valid   (valid_q),
      .target  (target)
  );

  always_ff @(posedge clk) begin
    for (int i = 0; i < LEAF_LINES; i++) begin
      if (install_do && target[i]) begin
        func_q[i]  <= install_func;
        pasid_q[i] <= install_pasid;
        line_q[i]  <= install_line_number;
        data_q[i]  <= install_line;
      end
    end
  end

endmodule
