// ============================================================================
// ebl_ref_pkg.sv : transaction-level reference model of ebl_hif
// ============================================================================

package ebl_ref_pkg;

  import ebl_pkg::*;

  typedef longint unsigned addr_t;

  // ==========================================================================
  // Run control
  // ==========================================================================

  int     error_count;
  longint cycle;

  // Rising clock edges so far. The testbench advances it on the falling
  // edge, so every model reads the same value at a rising edge, whatever
  // order the simulator runs them in there.
  longint clock_edges;

  function automatic void fail(string reason);
    error_count++;
    $display("EBL_TEST_FAIL %s (cycle %0d)", reason, cycle);
    $error("%s", reason);
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  // ==========================================================================
  // TLP
  // ==========================================================================

  class ebl_tlp;
    bit [      2:0] fmt;
    bit [      4:0] pkt_type;
    bit [      2:0] tc;
    bit [      2:0] attr;
    bit             td;
    bit             ep;
    bit [LEN_W-1:0] length;
    bit [RID_W-1:0] requester;
    bit [TAG_W-1:0] tag;
    bit [      3:0] first_be;
    bit [      3:0] last_be;
    bit [ PA_W-1:0] addr;
    bit [RID_W-1:0] completer;
    bit [      2:0] status;
    bit             bcm;
    bit [ BC_W-1:0] byte_count;
    bit [ LA_W-1:0] lower_addr;
    bit [     31:0] payload[$];

    // controller sideband and bookkeeping
    int        func;
    int        bar;
    longint    seq;
    longint    stamp;
    bit [127:0] raw_hdr;
    bit         use_raw;

    function bit has_data();
      return fmt[1];
    endfunction

    function bit is_4dw();
      return fmt[0];
    endfunction

    function bit is_cpl();
      return pkt_type == TYPE_CPL;
    endfunction

    function bit is_mrd();
      return pkt_type == TYPE_MEM && !fmt[1];
    endfunction

    function bit is_mwr();
      return pkt_type == TYPE_MEM && fmt[1];
    endfunction

    function bit is_posted();
      return is_mwr() || pkt_type[4:3] == 2'b10;
    endfunction

    function int len_dw();
      return (length == 0) ? 1024 : int'(length);
    endfunction

    function int bc_bytes();
      return (byte_count == 0) ? 4096 : int'(byte_count);
    endfunction

    // bytes a request covers, from its byte enables
    function int req_bytes();
      int first_off;
      int last_off;
      if (len_dw() == 1) begin
        if (first_be == 0) return 1;
        first_off = first_one(first_be);
        last_off  = last_one(first_be);
        return last_off - first_off + 1;
      end
      return 4 * len_dw() - first_one(first_be) - (3 - last_one(last_be));
    endfunction

    function addr_t first_byte();
      return {addr[63:2], 2'b00} + first_one(first_be);
    endfunction

    static function int first_one(bit [3:0] be);
      for (int i = 0; i < 4; i++) if (be[i]) return i;
      return 0;
    endfunction

    static function int last_one(bit [3:0] be);
      for (int i = 3; i >= 0; i--) if (be[i]) return i;
      return 3;
    endfunction

    // byte i of the payload is enabled by the byte enables
    function bit byte_enabled(int i);
      int dw;
      dw = i / 4;
      if (dw == 0) return first_be[i % 4];
      if (dw == len_dw() - 1) return last_be[i % 4];
      return 1'b1;
    endfunction

    function bit [7:0] payload_byte(int i);
      return payload[i / 4][8 * (i % 4) +: 8];
    endfunction

    function bit [127:0] pack();
      bit [31:0] dw0;
      bit [31:0] dw1;
      bit [31:0] dw2;
      bit [31:0] dw3;
      if (use_raw) return raw_hdr;
      dw0 = {fmt, pkt_type, tag[9], tc, tag[8], attr[2], 2'b00, td, ep, attr[1:0], 2'b00, length};
      dw3 = '0;
      if (is_cpl()) begin
        dw1 = {completer, status, bcm, byte_count};
        dw2 = {requester, tag[7:0], 1'b0, lower_addr};
      end else begin
        dw1 = {requester, tag[7:0], last_be, first_be};
        if (is_4dw()) begin
          dw2 = addr[63:32];
          dw3 = {addr[31:2], 2'b00};
        end else begin
          dw2 = {addr[31:2], 2'b00};
        end
      end
      return {dw3, dw2, dw1, dw0};
    endfunction

    function void unpack(bit [127:0] header);
      bit [31:0] dw0;
      bit [31:0] dw1;
      bit [31:0] dw2;
      bit [31:0] dw3;
      {dw3, dw2, dw1, dw0} = header;
      raw_hdr  = header;
      fmt      = dw0[31:29];
      pkt_type = dw0[28:24];
      tc       = dw0[22:20];
      attr     = {dw0[18], dw0[13:12]};
      td       = dw0[15];
      ep       = dw0[14];
      length   = dw0[9:0];
      if (pkt_type == TYPE_CPL) begin
        completer  = dw1[31:16];
        status     = dw1[15:13];
        bcm        = dw1[12];
        byte_count = dw1[11:0];
        requester  = dw2[31:16];
        tag        = {dw0[23], dw0[19], dw2[15:8]};
        lower_addr = dw2[6:0];
      end else begin
        requester = dw1[31:16];
        tag       = {dw0[23], dw0[19], dw1[15:8]};
        last_be   = dw1[7:4];
        first_be  = dw1[3:0];
        addr      = fmt[0] ? {dw2, dw3[31:2], 2'b00} : {32'h0, dw2[31:2], 2'b00};
      end
    endfunction

    function ebl_tlp copy();
      ebl_tlp other = new();
      other.unpack(pack());
      other.use_raw = use_raw;
      other.raw_hdr = raw_hdr;
      other.payload = payload;
      other.func    = func;
      other.bar     = bar;
      return other;
    endfunction

    function string sprint();
      string kind;
      if (is_cpl()) begin
        kind = has_data() ? "CplD" : "Cpl";
        return $sformatf("%s rid=%h tag=%0h cid=%h st=%0d bc=%0d la=%h len=%0d ep=%0b pl=%0d",
                         kind, requester, tag, completer, status, bc_bytes(), lower_addr,
                         len_dw(), ep, payload.size());
      end
      kind = is_mrd() ? "MRd" : is_mwr() ? "MWr" : $sformatf("T%0h/%0h", fmt, pkt_type);
      return $sformatf("%s%0d rid=%h tag=%0h addr=%h len=%0d be=%h/%h attr=%0h pl=%0d",
                       kind, is_4dw() ? 64 : 32, requester, tag, addr, len_dw(), first_be,
                       last_be, attr, payload.size());
    endfunction
  endclass

  function automatic ebl_tlp new_mem_req(bit write, addr_t address, int bytes,
                                         bit [RID_W-1:0] rid, bit [TAG_W-1:0] tag);
    ebl_tlp tlp = new();
    addr_t  last;
    int     dws;
    last         = address + bytes - 1;
    dws          = int'((last >> 2) - (address >> 2) + 1);
    tlp.fmt      = {1'b0, write, address[63:32] != 0};
    tlp.pkt_type = TYPE_MEM;
    tlp.length   = dws[LEN_W-1:0];
    tlp.requester = rid;
    tlp.tag      = tag;
    tlp.addr     = {address[63:2], 2'b00};
    tlp.first_be = 4'hF << address[1:0];
    if (dws == 1) begin
      tlp.first_be = tlp.first_be & (4'hF >> (3 - last[1:0]));
      tlp.last_be  = 4'h0;
    end else begin
      tlp.last_be = 4'hF >> (3 - last[1:0]);
    end
    return tlp;
  endfunction

  // ==========================================================================
  // Flow-control credits
  // ==========================================================================

  function automatic int data_credits(int dws);
    return (dws + 3) / 4;
  endfunction

  // credits are in PCIe modular form: n more fit when limit - (consumed + n)
  // taken mod 2^w is at most 2^(w-1)
  function automatic bit credit_fits(int limit, int consumed, int width);
    int unsigned span;
    span = (limit - consumed) & ((1 << width) - 1);
    return span <= (1 << (width - 1));
  endfunction

  // ==========================================================================
  // Host memory
  // ==========================================================================

  class ebl_host_mem;
    bit [511:0] lines[addr_t];

    static function bit [7:0] pattern(addr_t address);
      bit [31:0] mix;
      mix = address[31:0] * 32'h9E37_79B1 ^ address[63:32] * 32'h85EB_CA6B;
      return mix[23:16] ^ address[7:0];
    endfunction

    function bit [7:0] read_byte(addr_t address);
      if (lines.exists(address >> 6)) return lines[address >> 6][8 * (address % 64) +: 8];
      return pattern(address);
    endfunction

    function void write_byte(addr_t address, bit [7:0] value);
      addr_t index;
      index = address >> 6;
      if (!lines.exists(index)) begin
        bit [511:0] line;
        for (int i = 0; i < 64; i++) line[8 * i +: 8] = pattern((index << 6) + i);
        lines[index] = line;
      end
      lines[index][8 * (address % 64) +: 8] = value;
    endfunction

    function bit [31:0] read32(addr_t address);
      bit [31:0] value;
      for (int i = 0; i < 4; i++) value[8 * i +: 8] = read_byte(address + i);
      return value;
    endfunction

    function bit [63:0] read64(addr_t address);
      return {read32(address + 4), read32(address)};
    endfunction

    function void write32(addr_t address, bit [31:0] value);
      for (int i = 0; i < 4; i++) write_byte(address + i, value[8 * i +: 8]);
    endfunction

    function void write64(addr_t address, bit [63:0] value);
      write32(address, value[31:0]);
      write32(address + 4, value[63:32]);
    endfunction

    function void fill(addr_t address, int bytes, bit [31:0] seed);
      for (int i = 0; i < bytes; i++) write_byte(address + i, pattern(address + i + seed));
    endfunction
  endclass

  ebl_host_mem host = new();

  // ==========================================================================
  // Address plan of the testbench
  // ==========================================================================

  // host side regions, every one 4 KB aligned
  localparam addr_t BAR0_BASE    = 64'h0000_0000_8000_0000;
  localparam addr_t BAR2_BASE    = 64'h0000_0000_A000_0000;
  localparam addr_t MSI_BASE     = 64'h0000_0000_FEE0_0000;
  localparam addr_t TABLE_BASE   = 64'h0000_0040_0000_0000;
  localparam addr_t TABLE_END    = 64'h0000_0041_0000_0000;
  localparam addr_t RING_BASE    = 64'h0000_0042_0000_0000;
  localparam addr_t RING_END     = 64'h0000_0043_0000_0000;
  localparam addr_t DATA_BASE    = 64'h0000_0010_0000_0000;
  localparam bit [15:0] HOST_RID = 16'h0000;

  // message routing in the type field, message codes as {last_be, first_be}
  localparam logic [4:0] TYPE_MSG_LOCAL     = 5'b10100;
  localparam logic [4:0] TYPE_MSG_BROADCAST = 5'b10011;
  localparam bit [7:0]   MSG_VENDOR0        = 8'h7E;
  localparam bit [7:0]   MSG_VENDOR1        = 8'h7F;
  localparam bit [7:0]   MSG_PME_TURN_OFF   = 8'h19;

  // A host message of a function without its payload, 4DW as every message
  function automatic ebl_tlp host_message(int func, logic [4:0] kind, bit [7:0] code, int words);
    ebl_tlp tlp;
    tlp = new();
    tlp.fmt       = words == 0 ? FMT_4DW_NODATA : FMT_4DW_DATA;
    tlp.pkt_type  = kind;
    tlp.length    = 10'(words);
    tlp.first_be  = code[3:0];
    tlp.last_be   = code[7:4];
    tlp.requester = HOST_RID;
    tlp.func      = func;
    return tlp;
  endfunction

  function automatic addr_t bar0_addr(int func, int offset);
    return BAR0_BASE + addr_t'(func) * 64'h1_0000 + offset;
  endfunction

  function automatic addr_t bar2_addr(int func, int offset);
    return BAR2_BASE + addr_t'(func) * 64'h1000 + offset;
  endfunction

  function automatic addr_t msi_addr(int func, int vector);
    return MSI_BASE + addr_t'(func) * 64'h100 + vector * 16;
  endfunction

  function automatic bit [31:0] msi_data(int func, int vector);
    return 32'h4D00_0000 | (func << 8) | vector;
  endfunction

  function automatic bit [RID_W-1:0] func_rid(int func);
    return 16'h0100 + func;
  endfunction

  function automatic int rid_func(bit [RID_W-1:0] rid);
    return int'(rid) - 16'h0100;
  endfunction

  // ==========================================================================
  // Translation
  // ==========================================================================

  typedef struct {
    int    fault;
    addr_t pa;
    bit    no_snoop;
    int    size;
    int    level;
  } ebl_xlate_t;

  // per-function translation registers, mirrored by the driver
  addr_t pasid_base[MAX_FUNCS];
  int    pasid_size[MAX_FUNCS];

  // the host answers every table read of the function with an error
  bit    table_read_fails[MAX_FUNCS];

  function automatic ebl_xlate_t translate(int func, int pasid, addr_t va, bit write);
    ebl_xlate_t result;
    bit [63:0]  entry;
    addr_t      table_addr;
    int         index;
    result.fault    = FLT_NONE;
    result.pa       = 0;
    result.no_snoop = 0;
    result.size     = PAGE_4K;
    result.level    = 0;

    // PASID-table entry, PASID_SIZE holds a log2 count
    if (longint'(pasid) >= (longint'(1) << pasid_size[func])) begin
      result.fault = FLT_PASID_RANGE;
      return result;
    end
    if (table_read_fails[func]) begin
      result.fault = FLT_READ_ERR;
      return result;
    end
    entry = host.read64(pasid_base[func] + addr_t'(pasid) * 8);
    if (!entry[PTE_V]) begin
      result.fault = FLT_PASID_INV;
      return result;
    end
    if ((entry & PASID_RSVD) != 0) begin
      result.fault = FLT_PASID_RSVD;
      return result;
    end
    table_addr = {entry[PTE_ADDR_HI:PTE_ADDR_LO], 12'h000};

    // four levels, 4 is the root
    for (int level = LEVELS; level >= 1; level--) begin
      index = int'((va >> (PAGE_SHIFT + 9 * (level - 1))) & 9'h1FF);
      entry = host.read64(table_addr + addr_t'(index) * 8);
      result.level = level;
      if (!entry[PTE_V]) begin
        result.fault = FLT_PTE_INV;
        return result;
      end
      if (!entry[PTE_LEAF]) begin
        if (level == 1) begin
          result.fault = FLT_LEVEL;
          return result;
        end
        if ((entry & PTE_TABLE_RSVD) != 0) begin
          result.fault = FLT_PTE_RSVD;
          return result;
        end
        table_addr = {entry[PTE_ADDR_HI:PTE_ADDR_LO], 12'h000};
        continue;
      end
      if (level > 2) begin
        result.fault = FLT_LEVEL;
        return result;
      end
      if ((entry & PTE_RSVD_MASK) != 0 ||
          (level == 2 && ((entry & PTE_2M_RSVD) != 0 || entry[PTE_SIZE64K])) ||
          (level == 1 && entry[PTE_SIZE64K] && (entry & PTE_64K_RSVD) != 0)) begin
        result.fault = FLT_PTE_RSVD;
        return result;
      end
      if (!write && !entry[PTE_R]) begin
        result.fault = FLT_PERM_R;
        return result;
      end
      if (write && !entry[PTE_W]) begin
        result.fault = FLT_PERM_W;
        return result;
      end
      result.no_snoop = entry[PTE_NS];
      if (level == 2) begin
        result.size = PAGE_2M;
        result.pa   = {entry[PTE_ADDR_HI:21], 21'h0} | (va & 64'h1F_FFFF);
      end else if (entry[PTE_SIZE64K]) begin
        result.size = PAGE_64K;
        result.pa   = {entry[PTE_ADDR_HI:16], 16'h0} | (va & 64'hFFFF);
      end else begin
        result.pa = {entry[PTE_ADDR_HI:12], 12'h0} | (va & 64'hFFF);
      end
      return result;
    end
    return result;
  endfunction

  `include "ebl_ref_axi.svh"

  `include "ebl_ref_tlps.svh"

  `include "ebl_ref_msix.svh"

  // ==========================================================================
  // End of run
  // ==========================================================================

  function automatic void final_checks();
    foreach (live[i]) fail($sformatf("AXI request left unanswered: %s", live[i].sprint()));
    foreach (irq_wanted[key]) settle_maybe(key, $sformatf("MSI-X f%0d v%0d", key / VECTORS,
                                                          key % VECTORS));
    check_orders(1);
    for (int func = 0; func < MAX_FUNCS; func++)
      for (int i = 0; i < faults_wanted[func].size(); i++)
        if (!lenient_faults[func])
          fail($sformatf("no fault record for %s", faults_wanted[func][i].req.sprint()));
    foreach (irq_wanted[key])
      if (irq_wanted[key].size() != 0)
        fail($sformatf("interrupt f%0d v%0d raised and never sent", key / VECTORS, key % VECTORS));
    foreach (msi_extra[key])
      if (msi_extra[key] != 0)
        fail($sformatf("block interrupt f%0d v%0d expected and never sent", key / VECTORS,
                       key % VECTORS));
    foreach (wanted_events[i])
      fail($sformatf("error event function %0d code %0d never seen", wanted_events[i].func,
                     wanted_events[i].code));
    foreach (lost_suspects[i])
      fail($sformatf("error event function %0d code %0d not seen and ERR_LOST not read",
                     lost_suspects[i].func, lost_suspects[i].code));
  endfunction

endpackage
