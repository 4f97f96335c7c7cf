// ============================================================================
// ebl_xlate_host.svh : host tables and completer of the translation testbench
// ============================================================================

  // ==========================================================================
  // Host memory
  // ==========================================================================

  logic [63:0] mem[longint];
  longint next_page = 64'h1000_0000;
  longint reads = 0;
  bit bad_line[longint];

  function automatic longint alloc_page();
    automatic longint p = next_page;
    next_page += 4096;
    return p;
  endfunction

  function automatic logic [63:0] read_word(longint address);
    return mem.exists(address) ? mem[address] : 64'h0;
  endfunction

  longint pasid_table[NF];
  longint root[longint];

  function automatic longint root_of(int f, int pasid);
    automatic longint key = (longint'(f) << 32) | pasid;
    if (!root.exists(key)) begin
      root[key] = alloc_page();
      mem[pasid_table[f]+8*pasid] = root[key] | 64'h1;
    end
    return root[key];
  endfunction

  // map one page; size 0 4K, 1 64K, 2 2M
  function automatic void map(int f, int pasid, longint vpn, longint pfn, int size, bit r, bit w,
                              logic [63:0] extra = 0);
    automatic longint table_address = root_of(f, pasid);
    for (int level = 4; level >= 2; level--) begin
      automatic longint index = (vpn >> (9 * (level - 1))) & 511;
      automatic longint entry_address = table_address + 8 * index;
      if (level == 2 && size == 2) begin
        mem[entry_address] = (pfn << 12) | 64'h3 | (r << 2) | (w << 3) | extra;
        return;
      end
      if (!read_word(entry_address) [0]) mem[entry_address] = alloc_page() | 64'h1;
      table_address = read_word(entry_address) & 64'h000F_FFFF_FFFF_F000;
    end
    if (size == 1) begin
      for (int i = 0; i < 16; i++) begin
        mem[table_address+8*(((vpn&~15)+i)&511)] = (pfn << 12) | 64'h23 | (r << 2) | (w << 3) | extra;
      end
    end else begin
      mem[table_address+8*(vpn&511)] = (pfn << 12) | 64'h3 | (r << 2) | (w << 3) | extra;
    end
  endfunction

  // software walk as the table format states it
  typedef struct {
    ebl_fault_e fault;
    logic [PFN_W-1:0] pfn;
    bit r;
    bit w;
  } ref_t;
  function automatic ref_t ref_walk(int f, int pasid, longint vpn, bit write);
    ref_t result;
    logic [63:0] entry;
    longint table_address;
    result.fault = FLT_NONE;
    result.pfn = 0;
    result.r = 0;
    result.w = 0;
    if ((pasid >> 8) != 0) begin
      result.fault = FLT_PASID_RANGE;
      return result;
    end
    if (bad_line.exists((pasid_table[f] + 8 * pasid) & ~63)) begin
      result.fault = FLT_READ_ERR;
      return result;
    end
    entry = read_word(pasid_table[f] + 8 * pasid);
    if (!entry[0]) begin
      result.fault = FLT_PASID_INV;
      return result;
    end
    table_address = entry & 64'h000F_FFFF_FFFF_F000;
    for (int level = 4; level >= 1; level--) begin
      if (bad_line.exists((table_address + 8 * ((vpn >> (9 * (level - 1))) & 511)) & ~63)) begin
        result.fault = FLT_READ_ERR;
        return result;
      end
      entry = read_word(table_address + 8 * ((vpn >> (9 * (level - 1))) & 511));
      if (!entry[0]) begin
        result.fault = FLT_PTE_INV;
        return result;
      end
      if ((entry & PTE_RSVD_MASK) != 0) begin
        result.fault = FLT_PTE_RSVD;
        return result;
      end
      if (level >= 3 && entry[1]) begin
        result.fault = FLT_LEVEL;
        return result;
      end
      if (level == 1 && !entry[1]) begin
        result.fault = FLT_LEVEL;
        return result;
      end
      if (entry[1]) begin
        longint offset;
        if (level == 2) begin
          if (entry[5] || (entry & PTE_2M_RSVD) != 0) begin
            result.fault = FLT_PTE_RSVD;
            return result;
          end
          offset = vpn & 511;
        end else if (entry[5]) begin
          if ((entry & PTE_64K_RSVD) != 0) begin
            result.fault = FLT_PTE_RSVD;
            return result;
          end
          offset = vpn & 15;
        end else offset = 0;
        result.pfn = entry[51:12] | offset;
        result.r   = entry[2];
        result.w   = entry[3];
        if (write && !result.w) result.fault = FLT_PERM_W;
        if (!write && !result.r) result.fault = FLT_PERM_R;
        return result;
      end
      if ((entry & PTE_TABLE_RSVD) != 0) begin
        result.fault = FLT_PTE_RSVD;
        return result;
      end
      table_address = entry & 64'h000F_FFFF_FFFF_F000;
    end
    return result;
  endfunction

  // ==========================================================================
  // Tag manager
  // ==========================================================================

  int tags_held[NF];
  int next_tag = 512;
  bit tag_busy[int];
  int gnt_delay = 0;
  // functions shown at their tag cap whatever they hold
  bit force_full[NF];
  // tags held by the other user of the pool, counted against both caps
  int ring_tags[NF];
  // grants held back by request kind
  bit hold_demand_gnt[NF];
  bit hold_prefetch_gnt[NF];
  // requests withdrawn and asked again, prefetch grants
  bit     asked_q = 0;
  bit     asked_prefetch_q;
  int     asked_func_q;
  longint asked_addr_q;
  bit     withdrawn[longint];
  bit     asked_again[longint];
  int     prefetch_grants[int];
  int     withdrawals = 0;
  // tags are answered here by their completions only, never by a deadline
  assign itag.due = '0;
  always @(negedge clk) begin
    itag.gnt = 0;
    for (int f = 0; f < NF; f++) begin
      itag.func_full[f]    = tags_held[f] + ring_tags[f] >= INT_TAG_CAP || force_full[f];
      itag.func_pf_full[f] = tags_held[f] + ring_tags[f] >= INT_TAG_CAP - 1 || force_full[f];
    end
    #0;
    if (rst_n && itag.req_valid && !(itag.req_prefetch ? hold_prefetch_gnt[itag.req_func]
                                                       : hold_demand_gnt[itag.req_func])) begin
      if (gnt_delay == 0) gnt_delay = $urandom_range(3, 1);
      else begin
        gnt_delay--;
        if (gnt_delay == 0) begin
          int t;
          do begin
            t = 512 + $urandom_range(63, 0);
          end while (tag_busy.exists(
              t
          ));
          tag_busy[t] = 1;
          itag.gnt = 1;
          itag.gnt_tag = TAG_W'(t);
          tags_held[itag.req_func]++;
        end
      end
    end
  end

  // ==========================================================================
  // Transmit and completions
  // ==========================================================================

  typedef struct {
    longint due;
    int tag;
    longint addr;
    int func;
    logic [SEG_W-1:0] line;
  } cpl_t;
  cpl_t pending[$];
  int tag_func[int];
  int open_grants = 0;
  bit granted_last = 0;
  longint reads_func[int];
  bit hold_cpl[int];
  always @(negedge clk) begin
    tx.gnt = 0;
    tx.req_ready = 1;
    if (rst_n && !granted_last && open_grants < GNT_DEPTH && tx.rdy != 0) begin
      for (int f = 0; f < NF; f++)
      if (tx.rdy[f] && func_state.bme[f] && !tx.gnt) begin
        tx.gnt = 1;
        tx.gnt_func = FUNC_W'(f);
      end
    end
    granted_last = tx.gnt;
  end
  always @(posedge clk) begin
    if (tx.gnt) open_grants++;
    if (tx.req_valid && tx.req_ready) begin
      cpl_t c;
      open_grants--;
      c.due  = cycle + RTT + $urandom_range(RTT_JITTER, 0);
      c.tag  = int'(tx.req_tag);
      c.addr = tx.req_addr;
      c.func = int'(tx.req_func);
      for (int w = 0; w < 8; w++) c.line[64*w+:64] = read_word(c.addr + 8 * w);
      if (tx.req_len != 16 || tx.req_addr[5:0] != 0) fail("bad walk read shape");
      if (!tag_busy.exists(c.tag)) fail("read on a tag not granted");
      pending.push_back(c);
      reads++;
      reads_func[c.func] = reads_func.exists(c.func) ? reads_func[c.func] + 1 : 1;
    end
    if (itag.drop_valid) begin
      automatic int t = int'(itag.drop_tag);
      if (!tag_busy.exists(t)) fail("drop of a tag not held");
      foreach (pending[i])
      if (pending[i].tag == t) begin
        pending.delete(i);
        break;
      end
      tag_busy.delete(t);
      tags_held[tag_func_of(t)]--;
    end
  end
  int tag_owner[int];
  always @(posedge clk) if (itag.gnt) tag_owner[int'(itag.gnt_tag)] = int'(itag.req_func);
  function automatic int tag_func_of(int t);
    return tag_owner[t];
  endfunction

  always @(negedge clk) begin
    icpl.valid = 0;
    foreach (pending[i]) begin
      if (pending[i].due <= cycle && !hold_cpl.exists(pending[i].func)) begin
        icpl.valid = 1;
        icpl.tag = TAG_W'(pending[i].tag);
        icpl.data = pending[i].line;
        icpl.status = bad_line.exists(pending[i].addr) ? ICPL_UR : ICPL_OK;
        tag_busy.delete(pending[i].tag);
        tags_held[tag_owner[pending[i].tag]]--;
        pending.delete(i);
        break;
      end
    end
  end
