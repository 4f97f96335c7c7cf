// ============================================================================
// ebl_tlb_formal.sv : proof harness of TLB invalidation
// ============================================================================

module ebl_tlb_formal
  import ebl_pkg::*;
#(
    parameter int NF      = 2,
    parameter int ENTRIES = 4
) (
    input logic clk,
    input logic rst_n,

    input logic               lookup_valid,
    input logic [ FUNC_W-1:0] lookup_func,
    input logic [PASID_W-1:0] lookup_pasid,
    input logic [  VPN_W-1:0] lookup_vpn,

    input logic                         install_valid,
    input logic           [ FUNC_W-1:0] install_func,
    input logic           [PASID_W-1:0] install_pasid,
    input logic           [  VPN_W-1:0] install_vpn,
    input ebl_page_size_e               install_size,
    input logic           [  PFN_W-1:0] install_pfn,
    input logic                         install_read,
    input logic                         install_write,
    input logic                         install_ns,

    input logic                         inv_valid,
    input ebl_inv_kind_e                inv_kind,
    input logic           [ FUNC_W-1:0] inv_func,
    input logic           [PASID_W-1:0] inv_pasid,
    input logic           [  VPN_W-1:0] inv_vpn,
    input logic           [        5:0] inv_order,
    input logic                         clear_valid,
    input logic           [ FUNC_W-1:0] clear_func,

    // replacement victim, any one entry
    input logic [ENTRIES-1:0] victim_choice
);

  ebl_inv_if #(.NF(NF)) inv ();

  assign inv.valid = inv_valid;
  assign inv.kind  = inv_kind;
  assign inv.func  = inv_func;
  assign inv.pasid = inv_pasid;
  assign inv.vpn   = inv_vpn;
  assign inv.order = inv_order;
  assign inv.epoch = '0;

  logic                       select_hit;
  ebl_page_size_e             select_size;
  logic           [PFN_W-1:0] select_pfn;
  logic                       select_read;
  logic                       select_write;
  logic                       select_ns;

  ebl_tlb_array #(
      .ENTRIES(ENTRIES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_valid (lookup_valid),
      .lookup_func  (lookup_func),
      .lookup_pasid (lookup_pasid),
      .lookup_vpn   (lookup_vpn),
      .select_hit   (select_hit),
      .select_size  (select_size),
      .select_pfn   (select_pfn),
      .select_read  (select_read),
      .select_write (select_write),
      .select_ns    (select_ns),
      .install_valid(install_valid),
      .install_func (install_func),
      .install_pasid(install_pasid),
      .install_vpn  (install_vpn),
      .install_size (install_size),
      .install_pfn  (install_pfn),
      .install_read (install_read),
      .install_write(install_write),
      .install_ns   (install_ns),
      .inv          (inv),
      .clear_valid  (clear_valid),
      .clear_func   (clear_func)
  );

  // ==========================================================================
  // Reset at the start, the tracked page
  // ==========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // The array compares keys only as equal fields or equal prefixes of their
  // exclusive or, so every outcome for another page is the same as for page
  // 0 of function 0 and PASID 0 with all keys XORed with that page. The
  // tracked page is therefore fixed there, and the other keys differ from it
  // only in the lowest bit of each page size and of the 4 KB group above a
  // 2 MB page, and in the lowest PASID and function bit, which gives every
  // outcome of each compare. Free wide keys make the solver run out of time.
  localparam logic [ FUNC_W-1:0] page_func = '0;
  localparam logic [PASID_W-1:0] page_pasid = '0;
  localparam logic [  VPN_W-1:0] page_vpn = '0;

  // ==========================================================================
  // Scope of the invalidation and the install
  // ==========================================================================

  logic [VPN_W-1:0] range_mask;
  logic             inv_page;
  logic             install_page;
  logic [VPN_W-1:0] install_mask;
  logic             install_in_scope;

  always_comb begin
    range_mask = (int'(inv_order) >= VPN_W) ? '0 : ('1 << inv_order);

    inv_page = inv_valid && inv_func == page_func;
    if (inv_kind == INV_PASID) begin
      inv_page = inv_page && inv_pasid == page_pasid;
    end else if (inv_kind == INV_RANGE) begin
      inv_page = inv_page && inv_pasid == page_pasid && ((inv_vpn ^ page_vpn) & range_mask) == '0;
    end

    install_mask = '1;
    if (install_size != PAGE_4K) begin
      install_mask[3:0] = '0;
    end
    if (install_size == PAGE_2M) begin
      install_mask[8:0] = '0;
    end
    install_page = install_valid && install_func == page_func && install_pasid == page_pasid
        && ((install_vpn ^ page_vpn) & install_mask) == '0;

    // the same rule as the TLB's own, on the installed page
    install_in_scope = inv_valid && install_func == inv_func;
    if (inv_kind == INV_PASID) begin
      install_in_scope = install_in_scope && install_pasid == inv_pasid;
    end else if (inv_kind == INV_RANGE) begin
      install_in_scope = install_in_scope && install_pasid == inv_pasid
          && ((install_vpn ^ inv_vpn) & range_mask & install_mask) == '0;
    end
  end

  localparam logic [VPN_W-1:0] VPN_FREE = VPN_W'('h1211);

  always_comb begin
    if (started) begin
      assume (((lookup_vpn ^ page_vpn) & ~VPN_FREE) == '0);
      assume (((install_vpn ^ page_vpn) & ~VPN_FREE) == '0);
      assume (((inv_vpn ^ page_vpn) & ~VPN_FREE) == '0);
      assume ((lookup_pasid ^ page_pasid) <= PASID_W'(1));
      assume ((install_pasid ^ page_pasid) <= PASID_W'(1));
      assume ((inv_pasid ^ page_pasid) <= PASID_W'(1));
      assume ((lookup_func ^ page_func) <= FUNC_W'(1));
      assume ((install_func ^ page_func) <= FUNC_W'(1));
      assume ((inv_func ^ page_func) <= FUNC_W'(1));
      assume ((clear_func ^ page_func) <= FUNC_W'(1));
    end
  end

  // The TLB drops a walk result that an invalidation in the same cycle
  // covers, and its checker asserts so. Sizes are the three defined.
  always_comb begin
    if (rst_n) begin
      assume (!(install_valid && install_in_scope));
      assume (victim_choice != '0 && (victim_choice & (victim_choice - 1'b1)) == '0);
      assume (install_size == PAGE_4K || install_size == PAGE_64K || install_size == PAGE_2M);
      assume (!inv_valid || inv_kind == INV_PASID || inv_kind == INV_RANGE
              || inv_kind == INV_FUNC);
    end
  end

  // ==========================================================================
  // Property
  // ==========================================================================

  // dead: an invalidation covered the page and nothing installed it since
  logic dead;
  logic stale_lookup;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dead         <= 1'b0;
      stale_lookup <= 1'b0;
    end else begin
      if (inv_page) begin
        dead <= 1'b1;
      end else if (install_page) begin
        dead <= 1'b0;
      end
      stale_lookup <= dead && lookup_valid && lookup_func == page_func
          && lookup_pasid == page_pasid && lookup_vpn == page_vpn;
    end
  end

  // No valid entry covers the page while it is dead, which makes the
  // property inductive.
  logic entry_covers;

  always_comb begin
    entry_covers = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (dut.valid_q[i] && dut.func_q[i] == page_func && dut.pasid_q[i] == page_pasid
          && dut.vpn_q[i][VPN_W-1:9] == page_vpn[VPN_W-1:9]
          && (dut.skip_mid_q[i] || dut.vpn_q[i][8:4] == page_vpn[8:4])
          && (dut.skip_low_q[i] || dut.vpn_q[i][3:0] == page_vpn[3:0])) begin
        entry_covers = 1'b1;
      end
    end
  end

  dead_page_absent :
  assert property (@(posedge clk) !(rst_n && started && dead && entry_covers));

  // valid entries hold keys of the restricted space
  logic entry_outside;

  always_comb begin
    entry_outside = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (dut.valid_q[i] && ((((dut.vpn_q[i] ^ page_vpn) & ~(VPN_FREE | VPN_W'('h1ff))) != '0)
          || (dut.pasid_q[i] ^ page_pasid) > PASID_W'(1)
          || (dut.func_q[i] ^ page_func) > FUNC_W'(1))) begin
        entry_outside = 1'b1;
      end
    end
  end

  entry_keys_restricted :
  assert property (@(posedge clk) !(rst_n && started && entry_outside));

  no_stale_hit :
  assert property (@(posedge clk) !(rst_n && started && stale_lookup && select_hit));

  // reached: a lookup of the page after its entry was invalidated
  logic hit_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_seen <= 1'b0;
    end else if (select_hit) begin
      hit_seen <= 1'b1;
    end
  end

  stale_reached :
  cover property (@(posedge clk) rst_n && started && stale_lookup && hit_seen);

endmodule
