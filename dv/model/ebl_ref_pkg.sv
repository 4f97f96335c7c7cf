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
    bit [2:0]  fmt;
    bit [4:0]  pkt_type;
    bit [2:0]  tc;
    bit [2:0]  attr;
    bit        td;
    bit        ep;
    bit [9:0]  length;
    bit [15:0] requester;
    bit [9:0]  tag;
    bit [3:0]  first_be;
    bit [3:0]  last_be;
    bit [63:0] addr;
    bit [15:0] completer;
    bit [2:0]  status;
    bit        bcm;
    bit [11:0] byte_count;
    bit [6:0]  lower_addr;
    bit [31:0] payload[$];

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

  function automatic ebl_tlp new_mem_req(bit write, addr_t address, int bytes, bit [15:0] rid,
                                         bit [9:0] tag);
    ebl_tlp tlp = new();
    addr_t  last;
    int     dws;
    last         = address + bytes - 1;
    dws          = int'((last >> 2) - (address >> 2) + 1);
    tlp.fmt      = {1'b0, write, address[63:32] != 0};
    tlp.pkt_type = TYPE_MEM;
    tlp.length   = dws[9:0];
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

  function automatic bit [15:0] func_rid(int func);
    return 16'h0100 + func;
  endfunction

  function automatic int rid_func(bit [15:0] rid);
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

  // ==========================================================================
  // AXI requests of the engines
  // ==========================================================================

  // what a link down decided for a request that was live when it fell
  typedef enum int {
    FATE_NONE,
    FATE_LOST,
    FATE_SENT
  } ebl_link_fate_e;

  class ebl_axi_req;
    bit            write;
    int            id;
    addr_t         addr;
    int            len;
    int            size;
    int            burst;
    int            func;
    int            pasid;
    bit [1023:0]   wdata[$];
    bit [127:0]    wstrb[$];
    bit [1023:0]   rdata[$];
    bit [1:0]      resp[$];
    int            serial;
    longint        issue_cycle;
    longint        accept_cycle;
    longint        first_resp_cycle;
    longint        done_cycle;
    longint        stall_at_accept;
    bit            accepted;
    bit            done;

    // expected
    ebl_xlate_t    xlate;
    bit            exp_error;
    string         why;
    bit            may_error;
    bit            must_error[$];
    bit            might_error[$];
    bit [1023:0]   exp_data[$];
    addr_t         alt_pa;
    bit            has_alt;
    bit            exp_valid[$];
    int            total_bytes;
    int            covered_bytes;
    longint        last_tlp_seq;
    int            sent_bytes;
    longint        last_header_edge;
    int            sent_at_offer;
    longint        offer_edge;
    longint        w_done_edge;
    int            mrd_bytes;
    ebl_link_fate_e link_fate;
    int            sent_at_fall;

    function addr_t beat_addr(int beat);
      if (beat == 0) return addr;
      return (addr & ~addr_t'(127)) + 128 * beat;
    endfunction

    function int bytes();
      return (len + 1) * 128 - int'(addr % 128);
    endfunction

    function string sprint();
      return $sformatf("%s#%0d id=%0d f=%0d pasid=%0h va=%h len=%0d size=%0d burst=%0d",
                       write ? "W" : "R", serial, id, func, pasid, addr, len, size, burst);
    endfunction

    function bit all_slverr();
      if (resp.size() == 0) return 0;
      foreach (resp[i]) if (resp[i] != AXI_SLVERR) return 0;
      return 1;
    endfunction

    function bit any_slverr();
      foreach (resp[i]) if (resp[i] == AXI_SLVERR) return 1;
      return 0;
    endfunction
  endclass

  // CPL_TIMEOUT as the block applies it
  function automatic longint timeout_value(bit [31:0] data);
    data[2:0] = 3'b000;
    return data < CPL_TIMEOUT_MIN ? CPL_TIMEOUT_MIN : data;
  endfunction

  // ==========================================================================
  // Model state
  // ==========================================================================

  int     num_funcs   = 33;
  int     num_vfs     = 32;
  longint timeout_cycles = CPL_TIMEOUT_RESET;
  longint drain_bound = 1000;
  bit     link_down;

  // A link down resets every function. A request taken before the function's
  // flr_done, or in its cycle, is answered SLVERR.
  bit     link_reset_open[MAX_FUNCS];
  longint link_reset_done[MAX_FUNCS];
  bit     func_resetting[MAX_FUNCS];
  bit     func_bme[MAX_FUNCS];
  int     func_mps[MAX_FUNCS];
  int     func_mrrs[MAX_FUNCS];
  longint r_stall_cycles;
  longint b_stall_cycles;
  int     next_serial;
  longint tx_seq;

  ebl_axi_req live[$];
  ebl_axi_req finished[$];

  // pending write bytes of one function: physical address to request serial
  class ebl_byte_map;
    int       owner[addr_t];
    bit [7:0] value[addr_t];
  endclass

  ebl_byte_map wr_map[MAX_FUNCS];
  ebl_axi_req  by_serial[int];

  function automatic ebl_byte_map map_of(int func);
    if (wr_map[func] == null) wr_map[func] = new();
    return wr_map[func];
  endfunction

  // regions that non-DMA TLPs may write or read, per function
  typedef struct {
    addr_t base;
    addr_t bytes;
    string name;
  } ebl_region_t;
  ebl_region_t write_regions[$];

  // TLP log at the controller transmit side
  ebl_tlp tx_log[$];
  bit     keep_tx_log = 1;

  function automatic void reset_model();
    live.delete();
    for (int f = 0; f < MAX_FUNCS; f++) wr_map[f] = null;
  endfunction

  // ==========================================================================
  // Request checks at acceptance
  // ==========================================================================

  function automatic void expect_request(ebl_axi_req req);
    int first_lane;
    req.serial       = next_serial++;
    req.accepted     = 1;
    req.accept_cycle = cycle;
    req.stall_at_accept = req.write ? b_stall_cycles : r_stall_cycles;
    req.exp_error    = 0;
    req.why          = "";
    req.xlate.fault  = FLT_NONE;
    by_serial[req.serial] = req;

    if (req.burst != BURST_INCR) begin
      req.exp_error = 1;
      req.why = "burst type";
    end else if (req.size != DMA_SIZE) begin
      req.exp_error = 1;
      req.why = "size";
    end else if ((req.addr >> 12) != (((req.beat_addr(req.len) & ~addr_t'(127)) + 127) >> 12)) begin
      req.exp_error = 1;
      req.why = "4 KB crossing";
    end else if (req.func >= num_funcs) begin
      req.exp_error = 1;
      req.why = "function";
    end else if (link_reset_open[req.func] || link_reset_done[req.func] == cycle) begin
      req.exp_error = 1;
      req.why = "link-down reset";
    end else if (func_resetting[req.func]) begin
      req.exp_error = 1;
      req.why = "function in reset";
    end else if (!func_bme[req.func]) begin
      req.exp_error = 1;
      req.why = "bus master enable";
    end
    if (!req.exp_error) begin
      req.xlate = translate(req.func, req.pasid, req.addr, req.write);
      if (req.xlate.fault != FLT_NONE) begin
        req.exp_error = 1;
        req.why = $sformatf("fault %0d", req.xlate.fault);
      end
    end
    req.must_error.delete();
    for (int beat = 0; beat <= req.len; beat++) req.must_error.push_back(1'b0);

    // expected bytes
    req.total_bytes   = 0;
    req.covered_bytes = 0;
    req.last_tlp_seq  = -1;
    req.sent_bytes    = 0;
    req.last_header_edge = -1;
    req.sent_at_offer = 0;
    req.offer_edge    = -1;
    req.w_done_edge   = -1;
    req.mrd_bytes     = 0;
    req.link_fate     = FATE_NONE;
    if (!req.write) begin
      req.exp_data.delete();
      if (!req.exp_error) begin
        for (int beat = 0; beat <= req.len; beat++) begin
          bit [1023:0] data;
          addr_t       base;
          base = req.beat_addr(beat) & ~addr_t'(127);
          first_lane = int'(req.beat_addr(beat) % 128);
          data = '0;
          for (int lane = first_lane; lane < 128; lane++)
            data[8 * lane +: 8] = host.read_byte(req.xlate.pa + (base + lane - req.addr));
          req.exp_data.push_back(data);
        end
      end
    end else if (!req.exp_error && req.wdata.size() == req.len + 1) begin
      ebl_byte_map map;
      map = map_of(req.func);
      for (int beat = 0; beat <= req.len; beat++) begin
        addr_t base;
        base = req.beat_addr(beat) & ~addr_t'(127);
        for (int lane = 0; lane < 128; lane++) begin
          addr_t pa;
          if (!req.wstrb[beat][lane]) continue;
          if (base + lane < req.addr) continue;
          pa = req.xlate.pa + (base + lane - req.addr);
          if (map.owner.exists(pa))
            fail($sformatf("testbench: overlapping writes at %h (%s)", pa, req.sprint()));
          map.owner[pa] = req.serial;
          map.value[pa] = req.wdata[beat][8 * lane +: 8];
          req.total_bytes++;
        end
      end
    end
    live.push_back(req);
    if (req.xlate.fault != FLT_NONE) expect_fault(req);
  endfunction

  // ==========================================================================
  // Strobe rules
  // ==========================================================================

  // WSTRB must be all ones on middle beats and contiguous on the first and last
  function automatic bit strobes_legal(ebl_axi_req req);
    for (int beat = 0; beat <= req.len; beat++) begin
      bit [127:0] strobe;
      bit         seen_one;
      bit         seen_gap;
      strobe = req.wstrb[beat];
      if (beat != 0 && beat != req.len && strobe != '1) return 0;
      seen_one = 0;
      seen_gap = 0;
      for (int lane = 0; lane < 128; lane++) begin
        if (strobe[lane]) begin
          if (seen_gap) return 0;
          seen_one = 1;
        end else if (seen_one) begin
          seen_gap = 1;
        end
      end
      if (beat != req.len && beat != 0 && seen_gap) return 0;
      if (req.len > 0 && beat == 0 && !strobe[127]) return 0;
      if (req.len > 0 && beat == req.len && !strobe[0]) return 0;
    end
    return 1;
  endfunction

  // ==========================================================================
  // Responses
  // ==========================================================================

  function automatic void release_write_bytes(ebl_axi_req req);
    addr_t       keys[$];
    ebl_byte_map map;
    map = map_of(req.func);
    foreach (map.owner[pa]) if (map.owner[pa] == req.serial) keys.push_back(pa);
    foreach (keys[i]) begin
      map.owner.delete(keys[i]);
      map.value.delete(keys[i]);
    end
  endfunction

  function automatic void retire(ebl_axi_req req);
    foreach (live[i]) begin
      if (live[i] == req) begin
        live.delete(i);
        break;
      end
    end
    req.done       = 1;
    req.done_cycle = cycle;
    finished.push_back(req);
    if (finished.size() > 4096) void'(finished.pop_front());
  endfunction

  function automatic void check_read(ebl_axi_req req);
    bit any_error;
    if (req.resp.size() != req.len + 1) begin
      fail($sformatf("%s: %0d R beats, expected %0d", req.sprint(), req.resp.size(), req.len + 1));
      retire(req);
      return;
    end
    any_error = 0;
    for (int beat = 0; beat <= req.len; beat++) begin
      bit [1:0] resp;
      resp = req.resp[beat];
      if (resp != AXI_OKAY) any_error = 1;
      if (req.exp_error) begin
        if (resp != AXI_SLVERR)
          fail($sformatf("%s beat %0d: RRESP %0d, expected SLVERR (%s)", req.sprint(), beat, resp,
                         req.why));
        continue;
      end
      if (req.must_error[beat]) begin
        if (resp != AXI_SLVERR)
          fail($sformatf("%s beat %0d: RRESP %0d, expected SLVERR (injected error)", req.sprint(),
                         beat, resp));
        continue;
      end
      if (beat < req.might_error.size() && req.might_error[beat] && resp == AXI_SLVERR) continue;
      if (resp != AXI_OKAY) begin
        if (!req.may_error)
          fail($sformatf("%s beat %0d: RRESP %0d, expected OKAY", req.sprint(), beat, resp));
        continue;
      end
      for (int lane = int'(req.beat_addr(beat) % 128); lane < 128; lane++) begin
        if (req.rdata[beat][8 * lane +: 8] !== req.exp_data[beat][8 * lane +: 8]) begin
          fail($sformatf("%s beat %0d lane %0d: data %h, expected %h (pa %h)", req.sprint(), beat,
                         lane, req.rdata[beat][8 * lane +: 8], req.exp_data[beat][8 * lane +: 8],
                         req.xlate.pa + ((req.beat_addr(beat) & ~addr_t'(127)) + lane - req.addr)));
          break;
        end
      end
    end
    check_deadline(req);
    retire(req);
  endfunction

  function automatic void check_write(ebl_axi_req req);
    bit [1:0] resp;
    resp = req.resp.size() ? req.resp[0] : 2'bxx;
    if (req.link_fate == FATE_LOST) begin
      if (resp != AXI_SLVERR)
        fail($sformatf("%s: BRESP %0d, expected SLVERR (%0d of %0d bytes sent before link down)",
                       req.sprint(), resp, req.sent_at_fall, req.total_bytes));
      release_write_bytes(req);
      retire(req);
      return;
    end
    if (req.link_fate == FATE_SENT && resp != AXI_OKAY)
      fail($sformatf("%s: BRESP %0d, expected OKAY (every memory write sent before link down)",
                     req.sprint(), resp));
    if (req.exp_error) begin
      if (resp != AXI_SLVERR)
        fail($sformatf("%s: BRESP %0d, expected SLVERR (%s)", req.sprint(), resp, req.why));
      if (req.covered_bytes != 0)
        fail($sformatf("%s: %0d bytes written by an erroring write", req.sprint(),
                       req.covered_bytes));
    end else if (resp == AXI_OKAY) begin
      if (req.sent_at_offer != req.total_bytes || req.last_header_edge >= req.offer_edge)
        fail($sformatf("%s: B before its data, offered at edge %0d with %0d of %0d bytes sent, %s",
                       req.sprint(), req.offer_edge, req.sent_at_offer, req.total_bytes,
                       $sformatf("last header beat at edge %0d", req.last_header_edge)));
      check_deadline(req);
      retire(req);
      return;
    end else if (!req.may_error) begin
      fail($sformatf("%s: BRESP %0d, expected OKAY", req.sprint(), resp));
    end else if (req.covered_bytes != 0 && req.covered_bytes != req.total_bytes) begin
      note($sformatf("%s: SLVERR after %0d of %0d bytes", req.sprint(), req.covered_bytes,
                     req.total_bytes));
    end
    release_write_bytes(req);
    check_deadline(req);
    retire(req);
  endfunction

  // An MWr counts as sent at the edge where the controller takes its header
  // beat. Its bytes are credited to the writes that own them.
  function automatic void take_header(ebl_tlp tlp);
    int          func;
    addr_t       base;
    ebl_byte_map map;
    if (tlp.is_mrd()) begin
      take_mrd_header(tlp);
      return;
    end
    if (!tlp.is_mwr()) return;
    func = rid_func(tlp.requester);
    if (func < 0 || func >= MAX_FUNCS || wr_map[func] == null) return;
    map  = wr_map[func];
    base = {tlp.addr[63:2], 2'b00};
    for (int i = 0; i < 4 * tlp.len_dw(); i++) begin
      ebl_axi_req req;
      if (!tlp.byte_enabled(i) || !map.owner.exists(base + i)) continue;
      req = by_serial[map.owner[base + i]];
      req.sent_bytes++;
      req.last_header_edge = clock_edges;
    end
  endfunction

  // An MRd counts as sent at the same edge. Its bytes are credited to the
  // live read of its function that holds them.
  function automatic void take_mrd_header(ebl_tlp tlp);
    int    func;
    addr_t first;
    addr_t other;
    int    bytes;
    func  = rid_func(tlp.requester);
    first = tlp.first_byte();
    other = alias_of(first);
    bytes = tlp.req_bytes();
    foreach (live[i]) begin
      ebl_axi_req req;
      req = live[i];
      if (req.write || req.func != func || req.exp_error) continue;
      if (first >= req.xlate.pa && first + bytes <= req.xlate.pa + req.bytes() ||
          other >= req.xlate.pa && other + bytes <= req.xlate.pa + req.bytes() ||
          req.has_alt && first >= req.alt_pa && first + bytes <= req.alt_pa + req.bytes()) begin
        req.mrd_bytes += bytes;
        return;
      end
    end
  endfunction

  // The link falls before the next edge. A write whose memory writes have all
  // been taken counts as sent and is answered OKAY, any other is answered
  // SLVERR. A read that has not sent all its memory reads answers every beat
  // still to come SLVERR. Then every function goes through its reset.
  function automatic void link_fell();
    foreach (live[i]) begin
      ebl_axi_req req;
      req = live[i];
      if (req.exp_error) continue;
      if (req.write) begin
        if (req.total_bytes == 0) continue;
        req.link_fate    = req.sent_bytes == req.total_bytes ? FATE_SENT : FATE_LOST;
        req.sent_at_fall = req.sent_bytes;
      end else if (req.mrd_bytes < req.bytes()) begin
        req.link_fate = FATE_LOST;
        for (int beat = req.resp.size(); beat <= req.len; beat++) req.must_error[beat] = 1'b1;
      end
    end
    for (int f = 0; f < MAX_FUNCS; f++) begin
      link_reset_open[f] = f < num_funcs;
      link_reset_done[f] = -1;
    end
  endfunction

  // A B response is offered at the first edge where BVALID is high for it,
  // and the header beat of the burst's last MWr must be taken at an earlier
  // edge. A header beat at the offer edge itself fails in either order of the
  // two models there: credited first, it leaves last_header_edge equal to
  // offer_edge, and credited later, it leaves sent_at_offer short.
  function automatic void offer_b(ebl_axi_req req);
    req.sent_at_offer = req.sent_bytes;
    req.offer_edge    = clock_edges;
  endfunction

  function automatic void check_deadline(ebl_axi_req req);
    longint bound;
    longint stalled;
    stalled = (req.write ? b_stall_cycles : r_stall_cycles) - req.stall_at_accept;
    bound   = timeout_cycles + drain_bound + stalled;
    if (req.first_resp_cycle - req.accept_cycle > bound)
      fail($sformatf("%s: response %0d cycles after acceptance, bound %0d", req.sprint(),
                     req.first_resp_cycle - req.accept_cycle, bound));
  endfunction

  // requests still unanswered past their bound
  function automatic void check_overdue();
    foreach (live[i]) begin
      longint stalled;
      stalled = (live[i].write ? b_stall_cycles : r_stall_cycles) - live[i].stall_at_accept;
      if (live[i].first_resp_cycle == 0 &&
          cycle - live[i].accept_cycle > timeout_cycles + drain_bound + stalled) begin
        fail($sformatf("%s: no response %0d cycles after acceptance", live[i].sprint(),
                       cycle - live[i].accept_cycle));
        live[i].first_resp_cycle = cycle;
      end
    end
  endfunction

  // ==========================================================================
  // TLPs sent by the block
  // ==========================================================================

  function automatic bit in_region(addr_t address, int bytes, output string name);
    foreach (write_regions[i]) begin
      if (address >= write_regions[i].base &&
          address + bytes <= write_regions[i].base + write_regions[i].bytes) begin
        name = write_regions[i].name;
        return 1;
      end
    end
    name = "";
    return 0;
  endfunction

  function automatic void add_write_region(addr_t base, addr_t bytes, string name);
    ebl_region_t region;
    region.base  = base;
    region.bytes = bytes;
    region.name  = name;
    write_regions.push_back(region);
  endfunction

  // DMA MWr: every byte must belong to a live write of the function
  function automatic void check_dma_mwr(ebl_tlp tlp, int func);
    addr_t       base;
    int          owner;
    int          count;
    ebl_byte_map map;
    if (func < 0 || func >= MAX_FUNCS) return;
    map   = map_of(func);
    base  = {tlp.addr[63:2], 2'b00};
    owner = -1;
    count = 0;
    for (int i = 0; i < 4 * tlp.len_dw(); i++) begin
      addr_t      pa;
      ebl_axi_req req;
      if (!tlp.byte_enabled(i)) continue;
      pa = base + i;
      if (!map.owner.exists(pa)) begin
        fail($sformatf("MWr of function %0d writes %h, which no live write owns: %s", func, pa,
                       tlp.sprint()));
        return;
      end
      if (map.value[pa] != tlp.payload_byte(i)) begin
        fail($sformatf("MWr data at %h is %h, expected %h: %s", pa, tlp.payload_byte(i),
                       map.value[pa], tlp.sprint()));
        return;
      end
      req = by_serial[map.owner[pa]];
      if (tlp.attr[ATTR_NS] != req.xlate.no_snoop)
        fail($sformatf("MWr no-snoop %0b, expected %0b: %s", tlp.attr[ATTR_NS],
                       req.xlate.no_snoop, tlp.sprint()));
      req.covered_bytes++;
      req.last_tlp_seq = tlp.seq;
      map.owner.delete(pa);
      map.value.delete(pa);
      count++;
    end
    if (count == 0) fail($sformatf("MWr without enabled bytes: %s", tlp.sprint()));
  endfunction

  // A remapped page whose old and new frames hold the same bytes: until the
  // fence, a read may use either frame.
  addr_t page_alias[addr_t];

  function automatic void add_alias(addr_t first_pa, addr_t second_pa);
    page_alias[first_pa >> 12]  = second_pa >> 12;
    page_alias[second_pa >> 12] = first_pa >> 12;
  endfunction

  function automatic addr_t alias_of(addr_t pa);
    if (!page_alias.exists(pa >> 12)) return pa;
    return (page_alias[pa >> 12] << 12) | (pa & 64'hFFF);
  endfunction

  // DMA MRd: the range must lie in a live read of the function
  function automatic bit check_dma_mrd(ebl_tlp tlp, int func);
    addr_t first;
    int    bytes;
    first = tlp.first_byte();
    bytes = tlp.req_bytes();
    if (page_alias.exists(first >> 12)) begin
      addr_t other;
      other = alias_of(first);
      foreach (live[i]) begin
        if (live[i].write || live[i].func != func || live[i].exp_error) continue;
        if (other >= live[i].xlate.pa && other + bytes <= live[i].xlate.pa + live[i].bytes())
          return 1;
      end
    end
    foreach (live[i]) begin
      ebl_axi_req req;
      addr_t      start;
      req = live[i];
      if (req.write || req.func != func || req.exp_error) continue;
      start = req.xlate.pa;
      if (req.has_alt && first >= req.alt_pa && first + bytes <= req.alt_pa + req.bytes()) return 1;
      if (first >= start && first + bytes <= start + req.bytes()) begin
        if (tlp.attr[ATTR_NS] != req.xlate.no_snoop)
          fail($sformatf("MRd no-snoop %0b, expected %0b: %s", tlp.attr[ATTR_NS],
                         req.xlate.no_snoop, tlp.sprint()));
        return 1;
      end
    end
    return 0;
  endfunction

  // rules every TLP from the block keeps
  function automatic void check_tlp_form(ebl_tlp tlp);
    int func;
    if (tlp.is_cpl()) return;
    if (!tlp.is_mrd() && !tlp.is_mwr()) begin
      fail($sformatf("block sent an unexpected TLP type: %s", tlp.sprint()));
      return;
    end
    func = rid_func(tlp.requester);
    if (func < 0 || func >= num_funcs) begin
      fail($sformatf("TLP with requester ID %h of no function: %s", tlp.requester, tlp.sprint()));
      return;
    end
    if (tlp.is_4dw() != (tlp.addr[63:32] != 0))
      fail($sformatf("TLP address form does not fit its address: %s", tlp.sprint()));
    if (((tlp.addr & 64'hFFF) + 4 * tlp.len_dw()) > 4096)
      fail($sformatf("TLP crosses a 4 KB boundary: %s", tlp.sprint()));
    if (tlp.is_mwr() && 4 * tlp.len_dw() > func_mps[func])
      fail($sformatf("MWr of %0d bytes above MPS %0d: %s", 4 * tlp.len_dw(), func_mps[func],
                     tlp.sprint()));
    if (tlp.is_mrd() && tlp.req_bytes() > func_mrrs[func])
      fail($sformatf("MRd of %0d bytes above MRRS %0d: %s", tlp.req_bytes(), func_mrrs[func],
                     tlp.sprint()));
    if (tlp.len_dw() > 1 && (tlp.first_be == 0 || tlp.last_be == 0))
      fail($sformatf("TLP with an empty byte enable: %s", tlp.sprint()));
    if (tlp.has_data() && tlp.payload.size() != tlp.len_dw())
      fail($sformatf("TLP carries %0d DW, header says %0d: %s", tlp.payload.size(),
                     tlp.len_dw(), tlp.sprint()));
  endfunction

  // ==========================================================================
  // Error events
  // ==========================================================================

  // window writes given up at their timeout, or dropped after it
  localparam int EVENT_WIN_WR_TIMEOUT = 13;

  typedef struct {
    int         func;
    int         code;
    longint     cycle;
    bit [127:0] hdr;
    bit         check_hdr;
  } ebl_event_t;

  ebl_event_t seen_events[$];
  ebl_event_t wanted_events[$];
  bit         allow_code[int];

  // An event that finds its logger queue full is counted in ERR_LOST of its
  // function instead of being sent. A test that reads ERR_LOST sets
  // lost_reads_on, and an overdue event then waits in lost_suspects until
  // the test has read the register. lost_cleared is the cycle in which the
  // test last cleared it, and an event wanted before then may have been lost
  // before the clear.
  bit         lost_reads_on;
  ebl_event_t lost_suspects[$];
  longint     lost_cleared[MAX_FUNCS];

  function automatic void expect_event(int func, int code);
    ebl_event_t event_item;
    event_item.func  = func;
    event_item.code  = code;
    event_item.cycle = cycle;
    event_item.hdr   = '0;
    event_item.check_hdr = 0;
    wanted_events.push_back(event_item);
  endfunction

  // an event whose header must match exactly
  function automatic void expect_event_hdr(int func, int code, bit [127:0] hdr);
    ebl_event_t event_item;
    event_item.func  = func;
    event_item.code  = code;
    event_item.cycle = cycle;
    event_item.hdr   = hdr;
    event_item.check_hdr = 1;
    wanted_events.push_back(event_item);
  endfunction

  // take back one wanted event, when a reset ends the request another way
  function automatic void unexpect_event(int func, int code);
    foreach (wanted_events[i]) begin
      if (wanted_events[i].func == func && wanted_events[i].code == code) begin
        wanted_events.delete(i);
        return;
      end
    end
  endfunction

  // an event of this code may come from any function without being wanted
  function automatic void allow_event(int code);
    allow_code[code] = 1;
  endfunction

  // the same for one function only
  bit allow_func_code[int];

  function automatic void allow_event_of(int func, int code);
    allow_func_code[func * 32 + code] = 1;
  endfunction

  // a reset ended the reads of func another way: its wanted events may not come
  function automatic void drop_events_of(int func);
    for (int i = 0; i < wanted_events.size(); i++) begin
      if (func >= 0 && wanted_events[i].func != func) continue;
      allow_event_of(wanted_events[i].func, wanted_events[i].code);
      wanted_events.delete(i);
      i--;
    end
    for (int i = 0; i < lost_suspects.size(); i++) begin
      if (func >= 0 && lost_suspects[i].func != func) continue;
      lost_suspects.delete(i);
      i--;
    end
  endfunction

  function automatic void take_event(int func, int code, bit [127:0] hdr);
    ebl_event_t event_item;
    event_item.func  = func;
    event_item.code  = code;
    event_item.cycle = cycle;
    event_item.hdr   = hdr;
    seen_events.push_back(event_item);

    // The matching event wanted first is taken, because the events of a late
    // completion are entered with its future arrival cycle and must not take
    // the place of one that is already due.
    begin
      int pick;
      pick = -1;
      foreach (wanted_events[i]) begin
        if (wanted_events[i].func == func && wanted_events[i].code == code &&
            (!wanted_events[i].check_hdr || wanted_events[i].hdr == hdr) &&
            (pick < 0 || wanted_events[i].cycle < wanted_events[pick].cycle))
          pick = i;
      end
      if (pick >= 0) begin
        wanted_events.delete(pick);
        return;
      end
    end
    if (!allow_code.exists(code) && !allow_func_code.exists(func * 32 + code))
      fail($sformatf("unexpected error event: function %0d code %0d header %h", func, code, hdr));
  endfunction

  function automatic int count_events(int func, int code);
    int count;
    count = 0;
    foreach (seen_events[i])
      if (seen_events[i].func == func && seen_events[i].code == code) count++;
    return count;
  endfunction

  function automatic void check_events_overdue();
    for (int i = 0; i < wanted_events.size(); i++) begin
      if (cycle - wanted_events[i].cycle <= timeout_cycles + drain_bound) continue;
      if (lost_reads_on) begin
        if (wanted_events[i].cycle <= lost_cleared[wanted_events[i].func]) begin
          note($sformatf("error event function %0d code %0d not seen, wanted before %s",
                         wanted_events[i].func, wanted_events[i].code, "ERR_LOST was cleared"));
        end else begin
          lost_suspects.push_back(wanted_events[i]);
        end
      end else begin
        fail($sformatf("error event function %0d code %0d not seen within %0d cycles",
                       wanted_events[i].func, wanted_events[i].code,
                       timeout_cycles + drain_bound));
      end
      wanted_events.delete(i);
      i--;
    end
  endfunction

  // the test read ERR_LOST of func as set, or clear, and then cleared it
  function automatic void settle_lost(int func, bit lost_set);
    for (int i = 0; i < lost_suspects.size(); i++) begin
      if (lost_suspects[i].func != func) continue;
      if (lost_set)
        note($sformatf("error event function %0d code %0d not seen, ERR_LOST set", func,
                       lost_suspects[i].code));
      else
        fail($sformatf("error event function %0d code %0d neither seen nor counted in ERR_LOST",
                       func, lost_suspects[i].code));
      lost_suspects.delete(i);
      i--;
    end
    lost_cleared[func] = cycle;
  endfunction

  // ==========================================================================
  // Injected completion errors
  // ==========================================================================

  // the read chunk at pa must answer SLVERR and log code against func
  function automatic bit mark_error(int func, addr_t pa, int bytes, int code);
    if (pa != alias_of(pa) && mark_error_at(func, alias_of(pa), bytes, code)) return 1;
    return mark_error_at(func, pa, bytes, code);
  endfunction

  // Several live reads of one function can cover the chunk, and the TLP
  // does not tell which of them it belongs to. Each of them may then answer
  // SLVERR on the beats of the chunk, and none of them must.
  function automatic bit mark_error_at(int func, addr_t pa, int bytes, int code);
    ebl_axi_req owners[$];
    foreach (live[i]) begin
      ebl_axi_req req;
      req = live[i];
      if (req.write || req.func != func || req.exp_error) continue;
      if (pa < req.xlate.pa || pa + bytes > req.xlate.pa + req.bytes()) continue;
      owners.push_back(req);
    end
    foreach (owners[i]) begin
      ebl_axi_req req;
      req = owners[i];
      for (int beat = 0; beat <= req.len; beat++) begin
        addr_t lo;
        addr_t hi;
        lo = req.xlate.pa + (req.beat_addr(beat) - req.addr);
        hi = req.xlate.pa + (((req.beat_addr(beat) & ~addr_t'(127)) + 128) - req.addr);
        if (lo < pa + bytes && hi > pa) begin
          if (owners.size() == 1) begin
            req.must_error[beat] = 1'b1;
          end else begin
            while (req.might_error.size() <= beat) req.might_error.push_back(1'b0);
            req.might_error[beat] = 1'b1;
          end
        end
      end
    end
    if (owners.size() == 0) return 0;
    if (code != ERR_NONE) expect_event(func, code);
    return 1;
  endfunction

  // a reset or FLR may end the live requests of func with SLVERR
  function automatic void allow_errors(int func);
    foreach (live[i]) if (func < 0 || live[i].func == func) live[i].may_error = 1;
  endfunction

  // ==========================================================================
  // Ordering behind DMA writes
  // ==========================================================================

  typedef struct {
    longint     seq;
    string      what;
    ebl_axi_req write;
  } order_check_t;

  order_check_t order_checks[$];

  typedef ebl_axi_req ebl_req_q[$];

  // writes of func accepted so far and not yet answered
  function automatic ebl_req_q writes_before(int func, ebl_axi_req self);
    ebl_req_q list;
    foreach (live[i])
      if (live[i].write && live[i].func == func && live[i] != self && !live[i].exp_error)
        list.push_back(live[i]);
    return list;
  endfunction

  function automatic void order_after(longint seq, string what, ebl_req_q list);
    order_check_t item;
    foreach (list[i]) begin
      item.seq   = seq;
      item.what  = what;
      item.write = list[i];
      order_checks.push_back(item);
    end
  endfunction

  function automatic void check_orders(bit at_end);
    for (int i = 0; i < order_checks.size(); i++) begin
      order_check_t item;
      item = order_checks[i];
      if (!item.write.done && !at_end) continue;
      if (item.write.resp.size() != 0 && item.write.resp[0] == AXI_OKAY &&
          item.write.last_tlp_seq > item.seq)
        fail($sformatf("%s (TLP %0d) passed the last MWr (TLP %0d) of %s", item.what, item.seq,
                       item.write.last_tlp_seq, item.write.sprint()));
      if (item.write.covered_bytes != 0 && item.write.last_tlp_seq > item.seq && !item.write.done)
        fail($sformatf("%s (TLP %0d) passed MWr data of %s", item.what, item.seq,
                       item.write.sprint()));
      order_checks.delete(i);
      i--;
    end
  endfunction

  // ==========================================================================
  // MSI-X
  // ==========================================================================

  class ebl_irq_wait;
    int         func;
    int         vector;
    longint     cycle;
    longint     tx_mark;
    longint     maybe_seq;
    bit         maybe_sent;
    ebl_axi_req writes[$];
  endclass

  // A vector stops being pending when its message is granted the transmit
  // path, so a request taken while that message is still on its way gets a
  // message of its own. From the link this shows only as a request taken
  // fewer than IRQ_HANDOFF_TLPS TLPs before the message, which may be served
  // by it or by the next. The bound covers the eight grants of the transmit
  // order queue, five segments of the beat queue, the TLP being packed and
  // the TLPs of the two cycles a request takes to reach the pending bits.
  localparam int IRQ_HANDOFF_TLPS = 20;

  ebl_irq_wait irq_wanted[int][$];
  int          msi_extra[int];
  longint      msi_count[int];

  function automatic int irq_key(int func, int vector);
    return func * VECTORS + vector;
  endfunction

  // A request the block raises itself after a TLP of its own passes that
  // TLP as after, and only the writes accepted by then are ahead of it.
  function automatic void take_irq(int func, int vector, ebl_tlp after = null);
    ebl_irq_wait item = new();
    item.func    = func;
    item.vector  = vector;
    item.cycle   = cycle;
    item.tx_mark = tx_seq;
    item.writes  = writes_before(func, null);
    if (after != null) begin
      item.tx_mark = after.seq + 1;
      for (int i = 0; i < item.writes.size(); i++)
        if (item.writes[i].accept_cycle > after.stamp) begin
          item.writes.delete(i);
          i--;
        end
    end
    irq_wanted[irq_key(func, vector)].push_back(item);
    if ($test$plusargs("trace_irq"))
      note($sformatf("interrupt f%0d v%0d taken behind %0d writes", func, vector, item.writes.size()));
  endfunction

  // a message the block raises itself (fault ring)
  function automatic void expect_msi(int func, int vector);
    msi_extra[irq_key(func, vector)]++;
  endfunction

  // WAIT commands of a function in ring order, each with its status value and
  // the vector it raises, -1 for none
  typedef struct {
    bit [31:0] value;
    int        vector;
  } ebl_wait_irq_t;

  ebl_wait_irq_t wait_irqs[MAX_FUNCS][$];
  addr_t         wait_status_addr[MAX_FUNCS];

  function automatic void expect_wait(int func, addr_t status, bit [31:0] value, int vector);
    ebl_wait_irq_t item;
    item.value  = value;
    item.vector = vector;
    wait_status_addr[func] = status;
    wait_irqs[func].push_back(item);
  endfunction

  // The interrupt of a WAIT is an ordinary request taken when the controller
  // accepts its status write, so it may share a message with other requests
  // of a vector that is still pending. WAITs ahead of the one written were
  // dropped with their ring.
  function automatic void take_wait_status(ebl_tlp tlp);
    int func;
    func = rid_func(tlp.requester);
    if (func < 0 || func >= MAX_FUNCS || wait_status_addr[func] == 0) return;
    if ({tlp.addr[63:2], 2'b00} != wait_status_addr[func] || tlp.payload.size() == 0) return;
    for (int i = 0; i < wait_irqs[func].size(); i++) begin
      if (wait_irqs[func][i].value != tlp.payload[0]) continue;
      if (wait_irqs[func][i].vector >= 0) take_irq(func, wait_irqs[func][i].vector, tlp);
      for (int j = 0; j <= i; j++) void'(wait_irqs[func].pop_front());
      return;
    end
  endfunction

  // a request that a message may have served is settled as served by it
  function automatic void settle_maybe(int key, string what);
    for (int i = 0; i < irq_wanted[key].size(); i++) begin
      if (!irq_wanted[key][i].maybe_sent) continue;
      order_after(irq_wanted[key][i].maybe_seq, what, irq_wanted[key][i].writes);
      irq_wanted[key].delete(i);
      i--;
    end
  endfunction

  function automatic void take_msi(ebl_tlp tlp);
    int    func;
    int    vector;
    int    key;
    int    open_count;
    int    maybe_count;
    bit    served;
    addr_t offset;
    string what;
    offset = tlp.addr - MSI_BASE;
    func   = int'(offset / 256);
    vector = int'((offset % 256) / 16);
    key    = irq_key(func, vector);
    what   = $sformatf("MSI-X f%0d v%0d", func, vector);
    msi_count[key]++;
    if ($test$plusargs("trace_irq")) note($sformatf("%s sent as TLP %0d", what, tlp.seq));
    if (tlp.len_dw() != 1 || tlp.first_be != 4'hF || tlp.payload.size() != 1) begin
      fail($sformatf("MSI-X write is not one whole DW: %s", tlp.sprint()));
      return;
    end
    if (tlp.payload[0] != msi_data(func, vector))
      fail($sformatf("MSI-X data %h, expected %h: %s", tlp.payload[0], msi_data(func, vector),
                     tlp.sprint()));
    if (rid_func(tlp.requester) != func)
      fail($sformatf("MSI-X of function %0d sent with requester %h", func, tlp.requester));

    open_count  = 0;
    maybe_count = 0;
    served      = 0;
    if (irq_wanted.exists(key)) begin
      for (int i = 0; i < irq_wanted[key].size(); i++) begin
        if (irq_wanted[key][i].maybe_sent) maybe_count++;
        else open_count++;
      end
    end

    if (open_count != 0) begin
      // Requests of a pending vector share one message, which follows all
      // their writes. A request that the previous message may have served is
      // served by this one at the latest.
      for (int i = 0; i < irq_wanted[key].size(); i++) begin
        if (irq_wanted[key][i].maybe_sent) irq_wanted[key][i].maybe_seq = tlp.seq;
      end
      settle_maybe(key, what);
      for (int i = 0; i < irq_wanted[key].size(); i++) begin
        ebl_irq_wait item;
        item = irq_wanted[key][i];
        if ((served || maybe_count != 0) && tlp.seq - item.tx_mark <= IRQ_HANDOFF_TLPS) begin
          item.maybe_sent = 1;
          item.maybe_seq  = tlp.seq;
          continue;
        end
        served = 1;
        order_after(tlp.seq, what, item.writes);
        irq_wanted[key].delete(i);
        i--;
      end
    end else if (msi_extra.exists(key) && msi_extra[key] != 0) begin
      msi_extra[key]--;
    end else if (maybe_count != 0) begin
      // the previous message was granted before these requests were taken
      for (int i = 0; i < irq_wanted[key].size(); i++) irq_wanted[key][i].maybe_seq = tlp.seq;
      settle_maybe(key, what);
    end else begin
      fail($sformatf("MSI-X for function %0d vector %0d that nobody raised", func, vector));
    end
  endfunction

  // requests still waiting for a message
  function automatic int irq_waiting(int func, int vector);
    int key;
    int count;
    key   = irq_key(func, vector);
    count = 0;
    if (irq_wanted.exists(key))
      for (int i = 0; i < irq_wanted[key].size(); i++)
        if (!irq_wanted[key][i].maybe_sent) count++;
    return count;
  endfunction

  function automatic void forget_irqs(int func);
    for (int vector = 0; vector < VECTORS; vector++) begin
      int key;
      key = irq_key(func, vector);
      if (irq_wanted.exists(key)) begin
        settle_maybe(key, $sformatf("MSI-X f%0d v%0d", func, vector));
        irq_wanted[key].delete();
      end
      msi_extra[key] = 0;
    end
  endfunction

  // ==========================================================================
  // Fault records
  // ==========================================================================

  addr_t fault_ring_base[MAX_FUNCS];
  int    fault_ring_entries[MAX_FUNCS];
  int    fault_tail[MAX_FUNCS];
  int    fault_head[MAX_FUNCS];
  int    fault_queued[MAX_FUNCS];
  int    fault_dropped[MAX_FUNCS];

  class ebl_fault_wait;
    ebl_axi_req req;
    ebl_axi_req writes[$];
  endclass

  ebl_fault_wait faults_wanted[MAX_FUNCS][$];
  longint        fault_records[MAX_FUNCS];

  // Bus master enable cleared under traffic: a walk in flight may fault with
  // BME instead of what the tables give, so records of func are not matched.
  bit            lenient_faults[MAX_FUNCS];

  function automatic void expect_fault(ebl_axi_req req);
    ebl_fault_wait item = new();
    int            used;
    if (fault_ring_base[req.func] == 0) begin
      fault_dropped[req.func]++;
      return;
    end

    // a full ring drops the record and sets the overflow flag
    used = (fault_tail[req.func] - fault_head[req.func] + fault_ring_entries[req.func]) %
           fault_ring_entries[req.func] + fault_queued[req.func];
    if (used >= fault_ring_entries[req.func] - 1) begin
      fault_dropped[req.func]++;
      return;
    end
    fault_queued[req.func]++;
    item.req = req;
    item.writes = writes_before(req.func, req);
    faults_wanted[req.func].push_back(item);
  endfunction

  // a 16-byte record in some function's fault ring
  function automatic bit take_fault_record(ebl_tlp tlp);
    addr_t base;
    base = {tlp.addr[63:2], 2'b00};
    for (int func = 0; func < num_funcs; func++) begin
      bit [31:0] dw[4];
      int        code;
      int        pasid;
      int        rec_func;
      bit        write;
      addr_t     va;
      if (fault_ring_base[func] == 0) continue;
      if (base < fault_ring_base[func] ||
          base >= fault_ring_base[func] + addr_t'(fault_ring_entries[func]) * FLT_BYTES) continue;
      fault_records[func]++;
      if (tlp.len_dw() != 4 || base % FLT_BYTES != 0) begin
        fail($sformatf("fault record is not one 16-byte entry: %s", tlp.sprint()));
        return 1;
      end
      for (int i = 0; i < 4; i++) dw[i] = tlp.payload[i];
      code     = int'(dw[0][3:0]);
      write    = dw[0][4];
      rec_func = int'(dw[0][13:8]);
      pasid    = int'(dw[1][19:0]);
      va       = {dw[3], dw[2]};
      if (rec_func != func)
        fail($sformatf("fault record in the ring of function %0d names function %0d", func,
                       rec_func));
      if (base != fault_ring_base[func] + addr_t'(fault_tail[func]) * FLT_BYTES)
        fail($sformatf("fault record of function %0d at slot %0d, expected slot %0d", func,
                       (base - fault_ring_base[func]) / FLT_BYTES, fault_tail[func]));
      fault_tail[func] = (fault_tail[func] + 1) % fault_ring_entries[func];
      if (dw[0][31:14] != 0 || dw[0][7:5] != 0 || dw[1][31:20] != 0 || dw[3][31:16] != 0)
        fail($sformatf("fault record with reserved bits set: %h %h %h %h", dw[3], dw[2], dw[1],
                       dw[0]));
      for (int i = 0; i < faults_wanted[func].size(); i++) begin
        ebl_axi_req req;
        req = faults_wanted[func][i].req;
        if (req.addr != va || req.write != write || req.pasid != pasid) continue;
        fault_queued[func]--;
        if (code != req.xlate.fault && !(lenient_faults[func] && code == FLT_BME))
          fail($sformatf("fault record code %0d, expected %0d for %s", code, req.xlate.fault,
                         req.sprint()));
        order_after(tlp.seq, $sformatf("fault record of %s", req.sprint()),
                    faults_wanted[func][i].writes);
        faults_wanted[func].delete(i);
        return 1;
      end
      if (lenient_faults[func] && code == FLT_BME) return 1;
      fail($sformatf("fault record nobody expected: f%0d code %0d write %0b pasid %0h va %h", func,
                     code, write, pasid, va));
      return 1;
    end
    return 0;
  endfunction

  // registers of func back at their reset values, -1 for every function
  function automatic void reset_registers(int func);
    for (int f = 0; f < MAX_FUNCS; f++) begin
      if (func >= 0 && f != func) continue;
      pasid_base[f]         = 0;
      pasid_size[f]         = 0;
      fault_ring_base[f]    = 0;
      fault_ring_entries[f] = 0;
      fault_tail[f]         = 0;
      fault_head[f]         = 0;
      fault_queued[f]       = 0;
      faults_wanted[f].delete();
      wait_irqs[f].delete();
      forget_irqs(f);
      if (f == 0 && func < 0) timeout_cycles = CPL_TIMEOUT_RESET;
    end
  endfunction

  // ==========================================================================
  // Quarantine timeout
  // ==========================================================================

  // The quarantine timeout Q rises with a CPL_TIMEOUT write at once and
  // takes a lower value only seventeen quarantine ticks after the last write.
  // During the reset quarantine a write sets Q at once and restarts it.
  longint quarantine_q         = CPL_TIMEOUT_RESET;
  longint quarantine_next      = CPL_TIMEOUT_RESET;
  longint quarantine_drop      = -1;
  longint quarantine_reset_end = QUAR_TICKS * (CPL_TIMEOUT_RESET / TIMEOUT_TICKS);

  function automatic longint quarantine_timeout();
    if (quarantine_drop >= 0 && cycle >= quarantine_drop) begin
      quarantine_q    = quarantine_next;
      quarantine_drop = -1;
    end
    return quarantine_q;
  endfunction

  function automatic void quarantine_write(longint value);
    longint q;
    if (cycle < quarantine_reset_end) begin
      quarantine_q         = value;
      quarantine_next      = value;
      quarantine_drop      = -1;
      quarantine_reset_end = cycle + QUAR_TICKS * (value / TIMEOUT_TICKS);
      return;
    end
    q = quarantine_timeout();
    if (value > q) q = value;
    quarantine_q    = q;
    quarantine_next = value;
    quarantine_drop = cycle + QUAR_TICKS * (q / TIMEOUT_TICKS);
  endfunction

  function automatic void quarantine_reset();
    quarantine_q         = CPL_TIMEOUT_RESET;
    quarantine_next      = CPL_TIMEOUT_RESET;
    quarantine_drop      = -1;
    quarantine_reset_end = cycle + QUAR_TICKS * (CPL_TIMEOUT_RESET / TIMEOUT_TICKS);
  endfunction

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
