// ============================================================================
// ebl_walker_upper.sv : cache of level 4, 3 and 2 table pointers
// ============================================================================

module ebl_walker_upper
  import ebl_pkg::*;
  import ebl_walker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // deepest pointer lookup
    input  logic [ FUNC_W-1:0] lookup_func,
    input  logic [PASID_W-1:0] lookup_pasid,
    input  logic [ VPN_W-10:0] lookup_prefix,
    output logic               hit,
    output logic [  LEVEL_W-1:0] hit_level,
    output logic [  PFN_W-1:0] hit_table,

    // pointer install
    input logic               install_valid,
    input logic [ FUNC_W-1:0] install_func,
    input logic [PASID_W-1:0] install_pasid,
    input logic [  LEVEL_W-1:0] install_level,
    input logic [ VPN_W-10:0] install_vpn_prefix,
    input logic [  PFN_W-1:0] install_table,

          ebl_inv_if.dst              inv,
    input logic                       clear_valid,
    input logic          [FUNC_W-1:0] clear_func
);

  localparam int PREFIX_W = VPN_W - 9;

  // An entry of level l covers the page number bits above 9*(l-1).
  logic [UPPER_ENTRIES-1:0]               valid_q;
  logic [UPPER_ENTRIES-1:0][  FUNC_W-1:0] func_q;
  logic [UPPER_ENTRIES-1:0][ PASID_W-1:0] pasid_q;
  logic [UPPER_ENTRIES-1:0][   LEVEL_W-1:0] level_q;
  logic [UPPER_ENTRIES-1:0][PREFIX_W-1:0] prefix_q;
  logic [UPPER_ENTRIES-1:0][   PFN_W-1:0] table_q;

  logic [UPPER_ENTRIES-1:0]               owner;
  logic [UPPER_ENTRIES-1:0]               hit_2;
  logic [UPPER_ENTRIES-1:0]               hit_3;
  logic [UPPER_ENTRIES-1:0]               hit_4;
  logic [        PFN_W-1:0]               table_2;
  logic [        PFN_W-1:0]               table_3;
  logic [        PFN_W-1:0]               table_4;
  logic [UPPER_ENTRIES-1:0]               inv_hit;
  logic [UPPER_ENTRIES-1:0]               same_key;
  logic [UPPER_ENTRIES-1:0]               target;
  logic [     PREFIX_W-1:0]               install_prefix;
  logic                                   install_covered;
  logic                                   install_do;
  logic [     PREFIX_W-1:0]               range_mask;

  function automatic logic [PREFIX_W-1:0] level_mask(input logic [LEVEL_W-1:0] level);
    logic [PREFIX_W-1:0] mask;
    mask = '1;
    if (level == LEVEL_3) begin
      mask[8:0] = '0;
    end else if (level == LEVEL_4) begin
      mask[17:0] = '0;
    end
    return mask;
  endfunction

  // ==========================================================================
  // Lookup
  // ==========================================================================

  always_comb begin
    table_2 = '0;
    table_3 = '0;
    table_4 = '0;
    for (int i = 0; i < UPPER_ENTRIES; i++) begin
      owner[i] = valid_q[i] && func_q[i] == lookup_func && pasid_q[i] == lookup_pasid;
      hit_2[i] = owner[i] && level_q[i] == LEVEL_2 && prefix_q[i] == lookup_prefix;
      hit_3[i] = owner[i] && level_q[i] == LEVEL_3
          && prefix_q[i][PREFIX_W-1:9] == lookup_prefix[PREFIX_W-1:9];
      hit_4[i] = owner[i] && level_q[i] == LEVEL_4
          && prefix_q[i][PREFIX_W-1:18] == lookup_prefix[PREFIX_W-1:18];
      if (hit_2[i]) begin
        table_2 = table_2 | table_q[i];
      end
      if (hit_3[i]) begin
        table_3 = table_3 | table_q[i];
      end
      if (hit_4[i]) begin
        table_4 = table_4 | table_q[i];
      end
    end
  end

  always_comb begin
    hit       = 1'b1;
    hit_level = LEVEL_2;
    hit_table = table_2;
    if (!(|hit_2)) begin
      hit_level = LEVEL_3;
      hit_table = table_3;
      if (!(|hit_3)) begin
        hit_level = LEVEL_4;
        hit_table = table_4;
        hit       = |hit_4;
      end
    end
  end

  // ==========================================================================
  // Invalidation
  // ==========================================================================

  // Range mask over prefix
  always_comb begin
    for (int i = 0; i < PREFIX_W; i++) begin
      range_mask[i] = (i + 9) >= int'(inv.order);
    end
  end

  always_comb begin
    for (int i = 0; i < UPPER_ENTRIES; i++) begin
      inv_hit[i] = inv.valid && func_q[i] == inv.func;
      if (inv.kind == INV_PASID) begin
        inv_hit[i] = inv_hit[i] && pasid_q[i] == inv.pasid;
      end else if (inv.kind == INV_RANGE) begin
        inv_hit[i] = inv_hit[i] && pasid_q[i] == inv.pasid
            && ((prefix_q[i] ^ inv.vpn[VPN_W-1:9]) & level_mask(level_q[i]) & range_mask) == '0;
      end
      inv_hit[i] = inv_hit[i] || (clear_valid && func_q[i] == clear_func);
    end
  end

  // ==========================================================================
  // Install
  // ==========================================================================

  assign install_prefix = install_vpn_prefix & level_mask(install_level);

  always_comb begin
    install_covered = inv.valid && install_func == inv.func;
    if (inv.kind == INV_PASID) begin
      install_covered = install_covered && install_pasid == inv.pasid;
    end else if (inv.kind == INV_RANGE) begin
      install_covered = install_covered && install_pasid == inv.pasid
          && ((install_prefix ^ inv.vpn[VPN_W-1:9]) & level_mask(install_level) & range_mask) == '0;
    end
  end

  assign install_do = install_valid && !install_covered
      && !(clear_valid && install_func == clear_func);

  always_comb begin
    for (int i = 0; i < UPPER_ENTRIES; i++) begin
      same_key[i] = valid_q[i] && func_q[i] == install_func && pasid_q[i] == install_pasid
          && level_q[i] == install_level && prefix_q[i] == install_prefix;
    end
  end

  ebl_fill_slots #(
      .N(UPPER_ENTRIES)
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
    for (int i = 0; i < UPPER_ENTRIES; i++) begin
      if (install_do && target[i]) begin
        func_q[i]   <= install_func;
        pasid_q[i]  <= install_pasid;
        level_q[i]  <= install_level;
        prefix_q[i] <= install_prefix;
        table_q[i]  <= install_table;
      end
    end
  end

endmodule
