// ============================================================================
// ebl_tlb_array.sv : TLB entries, compare, select and replacement
// ============================================================================

module ebl_tlb_array
  import ebl_pkg::*;
#(
    parameter int ENTRIES = 64,
    parameter int IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // compare stage
    input logic               lookup_valid,
    input logic [ FUNC_W-1:0] lookup_func,
    input logic [PASID_W-1:0] lookup_pasid,
    input logic [  VPN_W-1:0] lookup_vpn,

    // select stage
    output logic                       select_hit,
    output ebl_page_size_e             select_size,
    output logic           [PFN_W-1:0] select_pfn,
    output logic                       select_read,
    output logic                       select_write,
    output logic                       select_ns,

    // install of a walk result
    input logic                         install_valid,
    input logic           [ FUNC_W-1:0] install_func,
    input logic           [PASID_W-1:0] install_pasid,
    input logic           [  VPN_W-1:0] install_vpn,
    input ebl_page_size_e               install_size,
    input logic           [  PFN_W-1:0] install_pfn,
    input logic                         install_read,
    input logic                         install_write,
    input logic                         install_ns,

    // invalidation and function reset
          ebl_inv_if.dst              inv,
    input logic                       clear_valid,
    input logic          [FUNC_W-1:0] clear_func
);

  localparam int MID_LO = 4;
  localparam int MID_HI = 8;
  localparam int TOP_LO = 9;

  // The low page number bits are ignored for larger pages: vpn[3:0] for 64 KB
  // and 2 MB pages, and vpn[8:4] for 2 MB pages.
  typedef struct packed {
    logic             skip_low;
    logic             skip_mid;
    logic [PFN_W-1:0] pfn;
    logic             read;
    logic             write;
    logic             ns;
  } data_t;

  logic  [ENTRIES-1:0]              valid_q;
  logic  [ENTRIES-1:0][ FUNC_W-1:0] func_q;
  logic  [ENTRIES-1:0][PASID_W-1:0] pasid_q;
  logic  [ENTRIES-1:0][  VPN_W-1:0] vpn_q;
  logic  [ENTRIES-1:0]              skip_low_q;
  logic  [ENTRIES-1:0]              skip_mid_q;
  logic  [ENTRIES-1:0][  PFN_W-1:0] pfn_q;
  logic  [ENTRIES-1:0]              read_q;
  logic  [ENTRIES-1:0]              write_q;
  logic  [ENTRIES-1:0]              ns_q;
  data_t [ENTRIES-1:0]              data_q;

  logic  [ENTRIES-1:0]              lookup_hit;
  logic  [ENTRIES-1:0]              hit_q;
  logic  [ENTRIES-1:0]              overwritten_q;
  data_t                            shadow_q;
  data_t                            selected;
  logic  [  IDX_W-1:0]              hit_index;

  logic  [ENTRIES-1:0]              inv_hit;
  logic  [ENTRIES-1:0]              clear_hit;
  logic  [ENTRIES-1:0]              overlap;
  logic  [ENTRIES-1:0]              victim;
  logic  [ENTRIES-1:0]              plru_victim;
  logic                             free_found;
  logic  [  IDX_W-1:0]              free_index;
  logic  [  IDX_W-1:0]              victim_index;
  logic  [  VPN_W-1:0]              install_page;
  data_t                            install_data;
  data_t                            victim_data;
  logic  [  VPN_W-1:0]              range_mask;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      data_q[i].skip_low = skip_low_q[i];
      data_q[i].skip_mid = skip_mid_q[i];
      data_q[i].pfn      = pfn_q[i];
      data_q[i].read     = read_q[i];
      data_q[i].write    = write_q[i];
      data_q[i].ns       = ns_q[i];
    end
  end

  // ==========================================================================
  // Compare
  // ==========================================================================

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      lookup_hit[i] = valid_q[i]
          && func_q[i] == lookup_func
          && pasid_q[i] == lookup_pasid
          && vpn_q[i][VPN_W-1:TOP_LO] == lookup_vpn[VPN_W-1:TOP_LO]
          && (data_q[i].skip_mid || vpn_q[i][MID_HI:MID_LO] == lookup_vpn[MID_HI:MID_LO])
          && (data_q[i].skip_low || vpn_q[i][MID_LO-1:0] == lookup_vpn[MID_LO-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_q <= '0;
    end else begin
      hit_q <= lookup_valid ? lookup_hit : '0;
    end
  end

  // ==========================================================================
  // Select
  // ==========================================================================

  // An entry replaced at the end of the compare cycle has new contents in
  // the select cycle, so a hit on it takes the copy saved at the install.
  always_comb begin
    selected  = '0;
    hit_index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (hit_q[i] && !overwritten_q[i]) begin
        selected = selected | data_q[i];
      end
      if (hit_q[i]) begin
        hit_index = hit_index | IDX_W'(i);
      end
    end
    if (|(hit_q & overwritten_q)) begin
      selected = selected | shadow_q;
    end
  end

  assign select_hit   = |hit_q;
  assign select_pfn   = selected.pfn;
  assign select_read  = selected.read;
  assign select_write = selected.write;
  assign select_ns    = selected.ns;

  always_comb begin
    if (selected.skip_mid) begin
      select_size = PAGE_2M;
    end else if (selected.skip_low) begin
      select_size = PAGE_64K;
    end else begin
      select_size = PAGE_4K;
    end
  end

  // ==========================================================================
  // Invalidation and function reset
  // ==========================================================================

  always_comb begin
    range_mask = '1;
    if (int'(inv.order) >= VPN_W) begin
      range_mask = '0;
    end else begin
      range_mask = '1 << inv.order;
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic [VPN_W-1:0] page_mask;
      logic             in_range;
      page_mask = '1;
      if (data_q[i].skip_low) begin
        page_mask[MID_LO-1:0] = '0;
      end
      if (data_q[i].skip_mid) begin
        page_mask[MID_HI:MID_LO] = '0;
      end
      in_range   = ((vpn_q[i] ^ inv.vpn) & page_mask & range_mask) == '0;
      inv_hit[i] = inv.valid && valid_q[i] && func_q[i] == inv.func;
      case (inv.kind)
        INV_PASID: inv_hit[i] = inv_hit[i] && pasid_q[i] == inv.pasid;
        INV_RANGE: inv_hit[i] = inv_hit[i] && pasid_q[i] == inv.pasid && in_range;
        default:   inv_hit[i] = inv_hit[i];
      endcase
      clear_hit[i] = clear_valid && func_q[i] == clear_func;
    end
  end

  // ==========================================================================
  // Install
  // ==========================================================================

  always_comb begin
    install_page          = install_vpn;
    install_data.skip_low = install_size != PAGE_4K;
    install_data.skip_mid = install_size == PAGE_2M;
    install_data.pfn      = install_pfn;
    install_data.read     = install_read;
    install_data.write    = install_write;
    install_data.ns       = install_ns;
    if (install_data.skip_low) begin
      install_page[MID_LO-1:0]     = '0;
      install_data.pfn[MID_LO-1:0] = '0;
    end
    if (install_data.skip_mid) begin
      install_page[MID_HI:MID_LO]     = '0;
      install_data.pfn[MID_HI:MID_LO] = '0;
    end
  end

  // An older entry that overlaps the new page in any size is dropped, so a
  // lookup never hits two entries.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      overlap[i] = valid_q[i]
          && func_q[i] == install_func
          && pasid_q[i] == install_pasid
          && vpn_q[i][VPN_W-1:TOP_LO] == install_page[VPN_W-1:TOP_LO]
          && (data_q[i].skip_mid || install_data.skip_mid
              || vpn_q[i][MID_HI:MID_LO] == install_page[MID_HI:MID_LO])
          && (data_q[i].skip_low || install_data.skip_low
              || vpn_q[i][MID_LO-1:0] == install_page[MID_LO-1:0]);
    end
  end

  // Victim selection
  ebl_ffs2 #(
      .N(ENTRIES)
  ) u_free_ffs (
      .vec  (~valid_q),
      .found(free_found),
      .idx  (free_index)
  );

  always_comb begin
    victim = plru_victim;
    if (free_found) begin
      victim             = '0;
      victim[free_index] = 1'b1;
    end
  end

  always_comb begin
    victim_index = '0;
    victim_data  = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (victim[i]) begin
        victim_index = victim_index | IDX_W'(i);
        victim_data  = victim_data | data_q[i];
      end
    end
  end

  ebl_tlb_plru #(
      .ENTRIES(ENTRIES)
  ) u_plru (
      .clk       (clk),
      .rst_n     (rst_n),
      .hit_valid (select_hit),
      .hit_index (hit_index),
      .fill_valid(install_valid),
      .fill_index(victim_index),
      .victim    (plru_victim)
  );

  // ==========================================================================
  // Entry state
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (install_valid && victim[i]) begin
          valid_q[i] <= 1'b1;
        end else if (inv_hit[i] || clear_hit[i] || (install_valid && overlap[i])) begin
          valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overwritten_q <= '0;
    end else begin
      overwritten_q <= install_valid ? victim : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (install_valid && victim[i]) begin
        func_q[i]     <= install_func;
        pasid_q[i]    <= install_pasid;
        vpn_q[i]      <= install_page;
        skip_low_q[i] <= install_data.skip_low;
        skip_mid_q[i] <= install_data.skip_mid;
        pfn_q[i]      <= install_data.pfn;
        read_q[i]     <= install_data.read;
        write_q[i]    <= install_data.write;
        ns_q[i]       <= install_data.ns;
      end
    end
    if (install_valid) begin
      shadow_q <= victim_data;
    end
  end

endmodule
