// ============================================================================
// ebl_tlb_ref_pkg.sv : page table and replacement reference for the TLB
// ============================================================================

package ebl_tlb_ref_pkg;
  import ebl_pkg::*;

  // ==========================================================================
  // Translation of one 4 KB page
  // ==========================================================================

  typedef struct {
    ebl_fault_e       fault;
    ebl_page_size_e   size;
    logic [VPN_W-1:0] base;
    logic [PFN_W-1:0] pfn;
    bit               read;
    bit               write;
    bit               ns;
  } xlate_t;

  typedef enum int {
    LAYOUT_2M,
    LAYOUT_64K,
    LAYOUT_4K,
    LAYOUT_MIXED,
    LAYOUT_RSVD,
    LAYOUT_2M_RO,
    LAYOUTS
  } layout_e;

  localparam int REGION_SHIFT = 9;

  // change generations
  int unsigned func_gen[int unsigned];
  int unsigned pasid_gen[longint unsigned];
  int unsigned region_gen[longint unsigned];
  int unsigned page_ver[longint unsigned];

  // forced region layouts
  int forced[longint unsigned];

  function automatic longint unsigned mix(longint unsigned value);
    longint unsigned z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // lookup keys
  function automatic longint unsigned pasid_key(int func, logic [PASID_W-1:0] pasid);
    return (longint'(func) << PASID_W) | longint'(pasid);
  endfunction

  function automatic longint unsigned region_key(int func, logic [PASID_W-1:0] pasid,
                                                 logic [VPN_W-1:0] vpn);
    return (pasid_key(func, pasid) << (VPN_W - REGION_SHIFT)) | longint'(vpn >> REGION_SHIFT);
  endfunction

  function automatic longint unsigned page_key(int func, logic [PASID_W-1:0] pasid,
                                               logic [VPN_W-1:0] base);
    return mix(pasid_key(func, pasid)) ^ longint'(base);
  endfunction

  function automatic int unsigned get_gen(longint unsigned key,
                                          ref int unsigned counters[longint unsigned]);
    return counters.exists(key) ? counters[key] : 0;
  endfunction

  function automatic longint unsigned region_seed(int func, logic [PASID_W-1:0] pasid,
                                                  logic [VPN_W-1:0] vpn);
    longint unsigned seed;
    seed = region_key(func, pasid, vpn);
    seed = mix(seed ^ (longint'(func_gen.exists(func) ? func_gen[func] : 0) << 40));
    seed = mix(seed ^ (longint'(get_gen(pasid_key(func, pasid), pasid_gen)) << 20));
    seed = mix(seed ^ longint'(get_gen(region_key(func, pasid, vpn), region_gen)));
    return seed;
  endfunction

  function automatic layout_e layout_of(int func, logic [PASID_W-1:0] pasid, logic [VPN_W-1:0] vpn);
    longint unsigned key;
    key = region_key(func, pasid, vpn);
    if (forced.exists(key)) begin
      return layout_e'(forced[key]);
    end
    return layout_e'(region_seed(func, pasid, vpn) % LAYOUTS);
  endfunction

  function automatic logic [VPN_W-1:0] size_mask(ebl_page_size_e size);
    case (size)
      PAGE_2M:  return ~VPN_W'(511);
      PAGE_64K: return ~VPN_W'(15);
      default:  return '1;
    endcase
  endfunction

  function automatic int size_order(ebl_page_size_e size);
    case (size)
      PAGE_2M:  return 9;
      PAGE_64K: return 4;
      default:  return 0;
    endcase
  endfunction

  // current translation of a page
  function automatic xlate_t lookup(int func, logic [PASID_W-1:0] pasid, logic [VPN_W-1:0] vpn);
    xlate_t          result;
    layout_e         layout;
    longint unsigned hash;
    int              quarter;
    layout       = layout_of(func, pasid, vpn);
    quarter      = int'(vpn[8:7]);
    result.fault = FLT_NONE;
    result.size  = PAGE_4K;
    case (layout)
      LAYOUT_2M, LAYOUT_2M_RO: result.size = PAGE_2M;
      LAYOUT_64K: result.size = PAGE_64K;
      LAYOUT_MIXED: begin
        if (quarter == 0) begin
          result.size = PAGE_64K;
        end else if (quarter == 2 || (quarter == 3 && vpn[1:0] == 2'd3)) begin
          result.fault = FLT_PTE_INV;
        end
      end
      LAYOUT_RSVD: begin
        if (vpn[2:0] == 3'd5) begin
          result.fault = FLT_PTE_RSVD;
        end else if (vpn[2:0] == 3'd6) begin
          result.fault = FLT_READ_ERR;
        end
      end
      default: ;
    endcase
    result.base = vpn & size_mask(result.size);
    hash = mix(
        region_seed(
            func, pasid, vpn
        ) ^ mix(
            longint'(result.base)
        ) ^ (longint'(get_gen(
            page_key(func, pasid, result.base), page_ver)) << 48)
    );
    result.pfn = PFN_W'(hash) & {4'hF, size_mask(result.size)};
    result.ns = hash[45];
    result.read = 1'b1;
    result.write = 1'b1;
    if (hash[47:44] == 4'd1) begin
      result.write = 1'b0;
    end else if (hash[47:44] == 4'd2) begin
      result.read = 1'b0;
    end
    if (layout == LAYOUT_2M_RO) begin
      result.write = 1'b0;
    end
    if (result.fault != FLT_NONE) begin
      result.pfn   = '0;
      result.read  = 1'b0;
      result.write = 1'b0;
      result.ns    = 1'b0;
    end
    return result;
  endfunction

  // ==========================================================================
  // Invalidation scope, as the interface contract states it
  // ==========================================================================

  // an entry of any size that overlaps the range matches
  function automatic bit covers(
      ebl_inv_kind_e kind, int inv_func, logic [PASID_W-1:0] inv_pasid, logic [VPN_W-1:0] inv_vpn,
      int order, int func, logic [PASID_W-1:0] pasid, logic [VPN_W-1:0] base, ebl_page_size_e size);
    logic [VPN_W-1:0] mask;
    if (func != inv_func) begin
      return 0;
    end
    if (kind == INV_FUNC) begin
      return 1;
    end
    if (pasid != inv_pasid) begin
      return 0;
    end
    if (kind == INV_PASID) begin
      return 1;
    end
    mask = (order >= VPN_W) ? '0 : ('1 << order);
    mask = mask & size_mask(size);
    return ((base ^ inv_vpn) & mask) == '0;
  endfunction

  // Changes that the host makes with an invalidation, limited to pages that
  // lie whole inside its scope.
  function automatic void change(ebl_inv_kind_e kind, int func, logic [PASID_W-1:0] pasid,
                                 logic [VPN_W-1:0] vpn, int order);
    logic [VPN_W-1:0] start;
    longint unsigned key;
    if (kind == INV_FUNC) begin
      func_gen[func] = (func_gen.exists(func) ? func_gen[func] : 0) + 1;
    end else if (kind == INV_PASID || order >= VPN_W) begin
      key = pasid_key(func, pasid);
      pasid_gen[key] = get_gen(key, pasid_gen) + 1;
    end else if (order >= REGION_SHIFT && order <= 12) begin
      start = vpn & ('1 << order);
      for (int r = 0; r < (1 << (order - REGION_SHIFT)); r++) begin
        key = region_key(func, pasid, start + (VPN_W'(r) << REGION_SHIFT));
        region_gen[key] = get_gen(key, region_gen) + 1;
      end
    end else if (order < REGION_SHIFT) begin
      start = vpn & ('1 << order);
      for (int page = 0; page < (1 << order); page++) begin
        xlate_t entry;
        entry = lookup(func, pasid, start + VPN_W'(page));
        if (size_order(entry.size) <= order && entry.base == start + VPN_W'(page)) begin
          key = page_key(func, pasid, entry.base);
          page_ver[key] = get_gen(key, page_ver) + 1;
        end
      end
    end
  endfunction

  // a change takes effect in the cycle after its invalidation
  typedef struct {
    longint             effective;
    ebl_inv_kind_e      kind;
    int                 func;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0]   vpn;
    int                 order;
  } change_t;

  change_t scheduled[$];

  function automatic void schedule_change(longint effective, ebl_inv_kind_e kind, int func,
                                          logic [PASID_W-1:0] pasid, logic [VPN_W-1:0] vpn,
                                          int order);
    change_t item;
    item.effective = effective;
    item.kind      = kind;
    item.func      = func;
    item.pasid     = pasid;
    item.vpn       = vpn;
    item.order     = order;
    scheduled.push_back(item);
  endfunction

  function automatic void sync_tables(longint upto);
    while (scheduled.size() > 0 && scheduled[0].effective <= upto) begin
      change(scheduled[0].kind, scheduled[0].func, scheduled[0].pasid, scheduled[0].vpn,
             scheduled[0].order);
      void'(scheduled.pop_front());
    end
  endfunction

  function automatic void clear_tables();
    scheduled.delete();
    func_gen.delete();
    pasid_gen.delete();
    region_gen.delete();
    page_ver.delete();
    forced.delete();
  endfunction

  // ==========================================================================
  // Replacement
  // ==========================================================================

  // The lowest invalid entry is filled first. Otherwise the victim is the
  // leaf that a binary tree of pointers reaches from its root, and a hit or
  // a fill turns every pointer on the entry's path away from it.
  class plru_model;
    int entries;
    bit pointer[int];
    bit valid[int];

    function new(int size);
      entries = size;
      clear();
    endfunction

    function void clear();
      pointer.delete();
      valid.delete();
      for (int i = 0; i < entries; i++) begin
        valid[i] = 0;
      end
    endfunction

    function int levels();
      return $clog2(entries);
    endfunction

    function void touch(int leaf);
      int node;
      node = 1;
      for (int level = levels() - 1; level >= 0; level--) begin
        bit side;
        side          = (leaf >> level) & 1;
        pointer[node] = !side;
        node          = 2 * node + side;
      end
    endfunction

    function int victim();
      int node;
      for (int i = 0; i < entries; i++) begin
        if (!valid[i]) begin
          return i;
        end
      end
      node = 1;
      for (int level = 0; level < levels(); level++) begin
        node = 2 * node + (pointer.exists(node) ? pointer[node] : 0);
      end
      return node - entries;
    endfunction
  endclass

endpackage
