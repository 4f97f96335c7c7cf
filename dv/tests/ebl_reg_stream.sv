// ============================================================================
// ebl_reg_stream.sv : register writes back to back at the full rate
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam bit [31:0] TIMEOUT      = 32'h0000_2000;
  localparam int        RUN          = 6;
  localparam int        TAG_WINDOW   = 192;
  localparam int        HOLE         = 'h404;
  localparam int        RING_LOG     = 4;
  localparam int        FIRST_CMDS   = 6;
  localparam int        SECOND_CMDS  = 5;
  localparam int        SHORT_LOG    = 2;
  localparam bit [31:0] WAIT_VALUE   = 32'h5A00_0000;
  localparam int        POLL_LIMIT   = 40000;
  localparam int        FLR_ROUNDS   = 3;
  localparam int        RATE_WRITES  = 256;
  localparam int        RATE_START   = 8;

  `include "ebl_case_common.svh"
  `include "ebl_reg_table.svh"

  // A read in flight and the values it may return. Posted writes may pass a
  // read, so the state after each later write of its register is allowed
  // beside the state after the writes ahead of it.
  typedef struct {
    ebl_tlp    request;
    int        func;
    int        offset;
    bit [31:0] want;
    bit [31:0] later[$];
    string     what;
  } pending_t;

  int        funcs[$];
  int        vf_a;
  int        vf_b;
  bit [31:0] shadow[int][int];
  pending_t  pending[$];
  longint    issued;
  longint    oldest_read;

  // ==========================================================================
  // Register tables
  // ==========================================================================

  // CMD_CTRL is left out, because a ring enabled by a stream fetches from
  // whatever base the stream wrote last.
  function automatic void function_regs(ref reg_t list[$]);
    list.delete();
    list.push_back(make_reg("FUNC_ID", REG_FUNC_ID, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("ERR_STATUS", REG_ERR_STATUS, ACC_W1C, 32'h0000_3FFE, 0));
    list.push_back(make_reg("ERR_FIRST", REG_ERR_FIRST, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("ERR_LOST", REG_ERR_LOST, ACC_W1C, 32'h0000_0001, 0));
    list.push_back(make_reg("ERR_HDR0", REG_ERR_HDR0, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("ERR_HDR3", REG_ERR_HDR3, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("PASID_BASE_LO", REG_PASID_BASE_LO, ACC_RW, 32'hFFFF_F000, 0));
    list.push_back(make_reg("PASID_BASE_HI", REG_PASID_BASE_HI, ACC_RW, 32'hFFFF_FFFF, 0));
    list.push_back(make_reg("PASID_SIZE", REG_PASID_SIZE, ACC_RW, 32'h0000_001F, 0, 0, 20));
    list.push_back(make_reg("CMD_BASE_LO", REG_CMD_BASE_LO, ACC_RW, 32'hFFFF_FFC0, 0));
    list.push_back(make_reg("CMD_BASE_HI", REG_CMD_BASE_HI, ACC_RW, 32'hFFFF_FFFF, 0));
    list.push_back(make_reg("CMD_SIZE", REG_CMD_SIZE, ACC_RW, 32'h0000_000F, 2, 2, 12, 1));
    list.push_back(make_reg("CMD_HEAD", REG_CMD_HEAD, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("CMD_TAIL", REG_CMD_TAIL, ACC_RW, 32'h0000_0FFF, 0));
    list.push_back(make_reg("CMD_STATUS", REG_CMD_STATUS, ACC_W1C, 32'h0000_0001, 0));
    list.push_back(make_reg("FLT_BASE_LO", REG_FLT_BASE_LO, ACC_RW, 32'hFFFF_FFC0, 0));
    list.push_back(make_reg("FLT_BASE_HI", REG_FLT_BASE_HI, ACC_RW, 32'hFFFF_FFFF, 0));
    list.push_back(make_reg("FLT_SIZE", REG_FLT_SIZE, ACC_RW, 32'h0000_000F, 2, 2, 12, 1));
    list.push_back(make_reg("FLT_HEAD", REG_FLT_HEAD, ACC_RW, 32'h0000_0FFF, 0));
    list.push_back(make_reg("FLT_TAIL", REG_FLT_TAIL, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("FLT_STATUS", REG_FLT_STATUS, ACC_W1C, 32'h0000_0001, 0));
    list.push_back(make_reg("FLT_CTRL", REG_FLT_CTRL, ACC_RW, 32'h0000_0F03, 0));
  endfunction

  function automatic void msix_regs(ref reg_t list[$]);
    list.delete();
    push_msix_regs(list);
  endfunction

  // CPL_TIMEOUT stays at or below 0x4000, so the quarantine timeout that
  // follows it stays short.
  function automatic void global_regs(ref reg_t list[$]);
    int blocks;
    blocks = tb_top.RDBUF_BYTES / BLK_BYTES;
    list.delete();
    list.push_back(make_reg("CPL_TIMEOUT", REG_CPL_TIMEOUT, ACC_RW, 32'hFFFF_FFF8, TIMEOUT,
                            'h400, 'h4000));
    list.push_back(make_reg("WIN_TIMEOUT", REG_WIN_TIMEOUT, ACC_RW, 32'hFFFF_FFF8, 'h1_0000,
                            'h400, 'hFFFF));
    foreach (funcs[i]) begin
      int f;
      f = funcs[i];
      list.push_back(make_reg($sformatf("DRR_WEIGHT%0d", f), int'(REG_DRR_WEIGHT) + 4 * f, ACC_RW,
                              32'h0000_FFFF, 512, 64, 'hFFFF, 1));
      list.push_back(make_reg($sformatf("TAG_QUOTA%0d", f), int'(REG_TAG_QUOTA) + 4 * f, ACC_RW,
                              32'h0000_03FF, tb_top.NUM_TAGS / 4, 32, tb_top.NUM_TAGS, 1));
      list.push_back(make_reg($sformatf("BLK_QUOTA%0d", f), int'(REG_BLK_QUOTA) + 4 * f, ACC_RW,
                              32'h0000_0FFF, blocks / 4, 64, blocks, 1));
      list.push_back(make_reg($sformatf("DESC_QUOTA%0d", f), int'(REG_DESC_QUOTA) + 4 * f, ACC_RW,
                              32'h0000_01FF, 64, 1, 256, 1));
      list.push_back(make_reg($sformatf("WLINE_QUOTA%0d", f), int'(REG_WLINE_QUOTA) + 4 * f,
                              ACC_RW, 32'h0000_01FF, 64, 32, 256, 1));
    end
  endfunction

  // the registers of one function, the PF globals with function 0
  function automatic void regs_of(int func, ref reg_t list[$]);
    reg_t more[$];
    function_regs(list);
    msix_regs(more);
    foreach (more[k]) list.push_back(more[k]);
    if (func == 0) begin
      global_regs(more);
      foreach (more[k]) list.push_back(more[k]);
    end
  endfunction

  function automatic void load_resets(int func);
    reg_t list[$];
    regs_of(func, list);
    foreach (list[k]) shadow[func][list[k].offset] = list[k].reset;
    shadow[func][REG_FUNC_ID] = {16'(VERSION), 2'b00, 6'(tb_top.NF - 1), 2'b00, 6'(func)};
    if (func == 0) shadow[0][REG_CPL_TIMEOUT] = TIMEOUT;
  endfunction

  // ==========================================================================
  // Register model
  // ==========================================================================

  // The clamp applies to the field after the byte enables, and ring indices
  // are masked with the ring size in force when they are written.
  function automatic bit [31:0] after_write(int func, reg_t r, bit [31:0] data, bit [3:0] be);
    bit [31:0] lanes;
    bit [31:0] old;
    bit [31:0] value;
    lanes = byte_mask(be);
    old   = shadow[func][r.offset];
    if (r.offset == REG_CMD_TAIL) r.mask = (32'h1 << shadow[func][REG_CMD_SIZE]) - 1;
    if (r.offset == REG_FLT_HEAD) r.mask = (32'h1 << shadow[func][REG_FLT_SIZE]) - 1;
    case (r.access)
      ACC_RO:  return old;
      ACC_W1C: return old & ~(data & lanes & r.mask);
      default: begin
        value = ((old & ~lanes) | (data & lanes)) & r.mask;
        if (r.clamped) begin
          if (int'(value) < r.low) value = r.low;
          if (int'(value) > r.high) value = r.high;
        end
        return value;
      end
    endcase
  endfunction

  function automatic bit in_range(reg_t r, bit [31:0] value);
    if (r.high < 0 || r.clamped) return 1;
    return int'(value) >= r.low && int'(value) <= r.high;
  endfunction

  function automatic bit [31:0] draw(reg_t r);
    if (r.high >= 0 && !r.clamped) return 32'(r.low + $urandom_range(r.high - r.low, 0));
    return $urandom();
  endfunction

  // byte data for a write of be whose result stays in the register's range
  function automatic bit [31:0] draw_bytes(int func, reg_t r, bit [3:0] be);
    bit [31:0] data;
    for (int tries = 0; tries < 64; tries++) begin
      data = $urandom();
      if (in_range(r, after_write(func, r, data, be))) return data;
    end
    return shadow[func][r.offset];
  endfunction

  // ==========================================================================
  // Host requests
  // ==========================================================================

  // Host tags wrap at 256, so reads in flight are collected before a tag
  // can come round again.
  task automatic count_request();
    if (pending.size() != 0 && issued - oldest_read >= TAG_WINDOW) collect();
    issued++;
  endtask

  function automatic void set_shadow(int func, int offset, bit [31:0] value);
    shadow[func][offset] = value;
    foreach (pending[i])
      if (pending[i].func == func && pending[i].offset == offset) pending[i].later.push_back(value);
  endfunction

  task automatic write_reg(int func, reg_t r, bit [31:0] data, bit [3:0] be = 4'hF);
    count_request();
    set_shadow(func, r.offset, after_write(func, r, data, be));
    tb_top.drv.mmio_write(func, 0, r.offset, data, be);
  endtask

  task automatic write_pair(int func, reg_t low_reg, reg_t high_reg, bit [63:0] data);
    count_request();
    set_shadow(func, low_reg.offset, after_write(func, low_reg, data[31:0], 4'hF));
    set_shadow(func, high_reg.offset, after_write(func, high_reg, data[63:32], 4'hF));
    tb_top.drv.mmio_write64(func, 0, low_reg.offset, data);
  endtask

  task automatic write_raw(int func, int offset, bit [31:0] data, bit [3:0] be = 4'hF);
    count_request();
    tb_top.drv.mmio_write(func, 0, offset, data, be);
  endtask

  task automatic read_expect(int func, int offset, bit [31:0] want, string what);
    pending_t item;
    count_request();
    if (pending.size() == 0) oldest_read = issued;
    item.request = tb_top.drv.host_request(1'b0, func, 0, offset, 4);
    item.func    = func;
    item.offset  = offset;
    item.want    = want;
    item.what    = what;
    tb_top.drv.reads_open++;
    tb_top.drv.send(item.request);
    pending.push_back(item);
  endtask

  task automatic read_shadow(int func, reg_t r, string what);
    read_expect(func, r.offset, shadow[func][r.offset], $sformatf("%s %s", what, r.name));
  endtask

  task automatic collect();
    while (pending.size() != 0) begin
      pending_t item;
      ebl_tlp   reply;
      item = pending.pop_front();
      tb_top.drv.wait_reply(item.request, reply);
      tb_top.drv.reads_open--;
      if (reply == null) continue;
      tb_top.drv.check_reply_header(item.request, reply, item.func);
      if (reply.status != CPL_SC || reply.payload.size() == 0)
        fail($sformatf("%s: offset %h of function %0d answered status %0d", item.what,
                       item.offset, item.func, reply.status));
      else if (reply.payload[0] !== item.want && !(reply.payload[0] inside {item.later}))
        fail($sformatf("%s: offset %h of function %0d reads %h, expected %h%s", item.what,
                       item.offset, item.func, reply.payload[0], item.want,
                       item.later.size() == 0 ? "" :
                       $sformatf(" or one of the %0d later writes", item.later.size())));
    end
  endtask

  task automatic read_word(int func, int offset, output bit [31:0] data);
    tb_top.drv.reg_read(func, offset, data);
  endtask

  // ==========================================================================
  // Receive port monitor
  // ==========================================================================

  longint takes[MAX_FUNCS];
  longint take_edges[MAX_FUNCS][$];
  bit     recording;
  bit     counting;
  longint low_edges;
  longint done_edge = -1;
  int     reset_func = -1;

  // Every value is sampled before the edge updates it, so a request and
  // flr_done seen at one edge were in the same cycle.
  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && tb_top.rx_valid && tb_top.rx_ready) begin
      for (int s = 0; s < SEGS; s++) begin
        ebl_tlp tlp;
        int     f;
        if (!tb_top.rx_sop[s]) continue;
        tlp = new();
        tlp.unpack(tb_top.rx_hdr[HDR_W * s +: HDR_W]);
        if (tlp.is_cpl()) continue;
        f = int'(tb_top.rx_func[FUNC_W * s +: FUNC_W]);
        takes[f]++;
        if (recording) take_edges[f].push_back(clock_edges);
      end
    end
    if (counting && tb_top.rx_valid && !tb_top.rx_ready) low_edges++;
    if (reset_func >= 0 && done_edge < 0 && tb_top.flr_done[reset_func]) done_edge = clock_edges;
  end

  // ==========================================================================
  // Runs of writes to one register
  // ==========================================================================

  task automatic case_last_value();
    case_begin("last_value");
    foreach (funcs[i]) begin
      reg_t list[$];
      regs_of(funcs[i], list);
      foreach (list[k]) for (int n = 0; n < RUN; n++) write_reg(funcs[i], list[k], draw(list[k]));
    end
    foreach (funcs[i]) begin
      reg_t list[$];
      regs_of(funcs[i], list);
      foreach (list[k]) read_shadow(funcs[i], list[k], "last of a run");
    end
    collect();

    // back to the reset values in one stream
    foreach (funcs[i]) begin
      reg_t list[$];
      regs_of(funcs[i], list);
      foreach (list[k])
        if (list[k].access == ACC_RW)
          write_reg(funcs[i], list[k], list[k].offset == REG_CPL_TIMEOUT ? TIMEOUT : list[k].reset);
      foreach (list[k]) read_shadow(funcs[i], list[k], "back to reset");
    end
    collect();
    case_end();
  endtask

  // byte enables of back-to-back writes merging into one register
  task automatic case_byte_merge();
    bit [3:0] enables[7];
    enables = '{4'h1, 4'h2, 4'h4, 4'h8, 4'h6, 4'h5, 4'hA};
    case_begin("byte_merge");
    foreach (funcs[i]) begin
      reg_t list[$];
      regs_of(funcs[i], list);
      foreach (list[k]) begin
        if (list[k].access != ACC_RW || list[k].offset == REG_CPL_TIMEOUT) continue;
        foreach (enables[e])
          write_reg(funcs[i], list[k], draw_bytes(funcs[i], list[k], enables[e]), enables[e]);
      end
      foreach (list[k]) read_shadow(funcs[i], list[k], "after byte writes");
    end
    collect();
    case_end();
  endtask

  // ==========================================================================
  // Reads right behind writes
  // ==========================================================================

  task automatic case_read_after_write();
    case_begin("read_after_write");
    foreach (funcs[i]) begin
      reg_t list[$];
      int   f;
      f = funcs[i];
      regs_of(f, list);
      foreach (list[k]) begin
        bit [3:0] be;
        write_reg(f, list[k], draw(list[k]));
        read_shadow(f, list[k], "right after a write of");
        be = 4'($urandom_range(15, 1));
        write_reg(f, list[k], draw_bytes(f, list[k], be), be);
        read_shadow(f, list[k], "right after a byte write of");
        write_reg(f, list[k], draw(list[k]));
        write_reg(f, list[k], draw(list[k]));
        read_shadow(f, list[k], "right after two writes of");
      end

      // a write of the next register between the write and the read
      for (int k = 1; k < list.size(); k++) begin
        write_reg(f, list[k - 1], draw(list[k - 1]));
        write_reg(f, list[k], draw(list[k]));
        read_shadow(f, list[k - 1], "behind a write of the next register");
      end
    end
    collect();
    case_end();
  endtask

  // ==========================================================================
  // Writes of functions interleaved
  // ==========================================================================

  task automatic case_interleaved();
    reg_t list[$];
    case_begin("interleaved_functions");
    function_regs(list);
    begin
      reg_t more[$];
      msix_regs(more);
      foreach (more[k]) list.push_back(more[k]);
    end
    for (int n = 0; n < 3; n++)
      foreach (list[k])
        foreach (funcs[i]) write_reg(funcs[i], list[k], draw(list[k]));
    foreach (list[k])
      foreach (funcs[i]) read_shadow(funcs[i], list[k], "interleaved with other functions");
    collect();
    case_end();
  endtask

  // ==========================================================================
  // ERR_STATUS write-one-to-clear with events in the stream
  // ==========================================================================

  localparam bit [31:0] BIT_WR = 32'h1 << ERR_UNMAPPED_WR;
  localparam bit [31:0] BIT_CA = 32'h1 << ERR_CA_SENT;

  ebl_tlp first_hdr[MAX_FUNCS];

  task automatic unmapped(int func, bit capture);
    ebl_tlp tlp;
    count_request();
    tlp = tb_top.drv.host_request(1'b1, func, 0, HOLE, 4);
    tlp.payload.push_back(32'h0BAD_0000 | func);
    if (capture) begin
      first_hdr[func] = tlp;
      expect_event_hdr(func, ERR_UNMAPPED_WR, tlp.pack());
    end else begin
      expect_event(func, ERR_UNMAPPED_WR);
    end
    tb_top.drv.send(tlp);
  endtask

  // three DWs to the PASID registers, dropped whole
  task automatic oversize(int func);
    ebl_tlp tlp;
    count_request();
    tlp = tb_top.drv.host_request(1'b1, func, 0, REG_PASID_BASE_LO, 12);
    for (int i = 0; i < 3; i++) tlp.payload.push_back(32'hFFFF_FFFF);
    expect_event(func, ERR_CA_SENT);
    tb_top.drv.send(tlp);
  endtask

  task automatic err_write(int func, bit [31:0] data, bit [3:0] be = 4'hF);
    write_raw(func, REG_ERR_STATUS, data, be);
  endtask

  // writes that clear neither bit
  task automatic keep_writes(int func);
    err_write(func, 32'h0);
    err_write(func, ~(BIT_WR | BIT_CA));
    err_write(func, 32'hFFFF_FFFF, 4'hE);
  endtask

  task automatic check_errors(bit [31:0] want_status, int want_first, string what);
    foreach (funcs[i]) begin
      int f;
      f = funcs[i];
      read_expect(f, REG_ERR_STATUS, want_status, $sformatf("%s, ERR_STATUS", what));
      read_expect(f, REG_ERR_FIRST, want_first < 0 ? 32'h0 : 32'h8000_0000 | want_first,
                  $sformatf("%s, ERR_FIRST", what));
    end
    collect();
  endtask

  task automatic settle_events();
    foreach (funcs[i]) tb_top.drv.sync(funcs[i]);
    tb_top.idle(400);
  endtask

  task automatic case_err_status();
    case_begin("err_status_w1c");
    err_ready_pct = 100;
    foreach (funcs[i]) begin
      write_raw(funcs[i], REG_ERR_STATUS, 32'hFFFF_FFFF);
      write_raw(funcs[i], REG_ERR_LOST, 32'hFFFF_FFFF);
    end
    settle_events();
    check_errors(0, -1, "cleared");

    // events between writes that clear nothing
    for (int n = 0; n < 3; n++)
      foreach (funcs[i]) begin
        keep_writes(funcs[i]);
        unmapped(funcs[i], n == 0);
        keep_writes(funcs[i]);
        if (n == 1) oversize(funcs[i]);
      end
    settle_events();
    check_errors(BIT_WR | BIT_CA, ERR_UNMAPPED_WR, "events between writes of 0");
    foreach (funcs[i]) begin
      bit [127:0] hdr;
      hdr = first_hdr[funcs[i]].pack();
      for (int d = 0; d < 4; d++)
        read_expect(funcs[i], int'(REG_ERR_HDR0) + 4 * d, hdr[32 * d +: 32], "first header");
    end
    collect();

    // CA_SENT cleared and set again by a later event
    foreach (funcs[i]) begin
      err_write(funcs[i], BIT_CA, 4'h1);
      keep_writes(funcs[i]);
      oversize(funcs[i]);
      keep_writes(funcs[i]);
    end
    settle_events();
    check_errors(BIT_WR | BIT_CA, ERR_UNMAPPED_WR, "CA_SENT cleared before a new CA_SENT");

    // the captured code cleared, the next event captured
    foreach (funcs[i]) begin
      err_write(funcs[i], BIT_WR, 4'h1);
      err_write(funcs[i], 32'h0);
      unmapped(funcs[i], 1);
      keep_writes(funcs[i]);
    end
    settle_events();
    check_errors(BIT_WR | BIT_CA, ERR_UNMAPPED_WR, "UNMAPPED_WR cleared before a new one");
    foreach (funcs[i]) begin
      bit [127:0] hdr;
      hdr = first_hdr[funcs[i]].pack();
      for (int d = 0; d < 4; d++)
        read_expect(funcs[i], int'(REG_ERR_HDR0) + 4 * d, hdr[32 * d +: 32], "second header");
    end
    collect();

    // both cleared, read right behind the clear
    foreach (funcs[i]) begin
      err_write(funcs[i], BIT_WR | BIT_CA);
      read_expect(funcs[i], REG_ERR_STATUS, 32'h0, "right after the last clear");
      read_expect(funcs[i], REG_ERR_FIRST, 32'h0, "ERR_FIRST right after the last clear");
    end
    collect();
    err_ready_pct = 70;
    case_end();
  endtask

  // The controller takes no event, so the unmapped writes of one VF find
  // the logger queue full and set ERR_LOST, also between its own writes.
  task automatic lost_writes(int func, int count);
    for (int n = 0; n < count; n++) write_raw(func, HOLE, 32'h0);
  endtask

  task automatic case_err_lost();
    case_begin("err_lost_w1c");
    allow_event_of(vf_a, ERR_UNMAPPED_WR);
    err_ready_pct = 0;
    tb_top.idle(4);
    lost_writes(vf_a, 12);
    settle_events();
    read_expect(vf_a, REG_ERR_LOST, 32'h1, "queue full, ERR_LOST");
    collect();
    for (int n = 0; n < 4; n++) begin
      write_raw(vf_a, REG_ERR_LOST, 32'h0);
      write_raw(vf_a, REG_ERR_LOST, 32'hFFFF_FFFE);
      lost_writes(vf_a, 2);
      write_raw(vf_a, REG_ERR_LOST, 32'hFFFF_FFFF, 4'hE);
    end
    settle_events();
    foreach (funcs[i])
      read_expect(funcs[i], REG_ERR_LOST, funcs[i] == vf_a, "behind writes without bit 0, ERR_LOST");
    collect();
    write_raw(vf_a, REG_ERR_LOST, 32'h1, 4'h1);
    read_expect(vf_a, REG_ERR_LOST, 32'h0, "right after its clear, ERR_LOST");
    collect();
    err_ready_pct = 100;
    tb_top.idle(200);
    write_raw(vf_a, REG_ERR_STATUS, 32'hFFFF_FFFF);
    write_raw(vf_a, REG_ERR_LOST, 32'hFFFF_FFFF);
    read_expect(vf_a, REG_ERR_STATUS, 32'h0, "cleared after the flood, ERR_STATUS");
    read_expect(vf_a, REG_ERR_FIRST, 32'h0, "cleared after the flood, ERR_FIRST");
    collect();
    err_ready_pct = 70;
    case_end();
  endtask

  // ==========================================================================
  // MSI-X table
  // ==========================================================================

  task automatic case_msix();
    reg_t list[$];
    case_begin("msix_table");
    msix_regs(list);
    foreach (funcs[i]) begin
      int f;
      f = funcs[i];

      // two-DW writes of each vector
      for (int v = 0; v < VECTORS; v++) begin
        write_pair(f, list[4 * v], list[4 * v + 1], {$urandom(), $urandom()});
        write_pair(f, list[4 * v + 2], list[4 * v + 3], {$urandom(), $urandom()});
      end

      // every word of a vector, twice, then its neighbour
      for (int v = 0; v < VECTORS; v++)
        for (int n = 0; n < 2; n++)
          for (int w = 0; w < 4; w++) write_reg(f, list[4 * v + w], $urandom());

      // bytes of one word of two vectors in turn
      for (int v = 0; v < VECTORS; v += 2)
        for (int b = 0; b < 4; b++)
          for (int w = 0; w < 3; w++) begin
            write_reg(f, list[4 * v + w], $urandom(), 4'(1 << b));
            write_reg(f, list[4 * (v + 1) + w], $urandom(), 4'(1 << b));
          end

      // vector control in a run, ending masked on even vectors
      for (int v = 0; v < VECTORS; v++) begin
        write_reg(f, list[4 * v + 3], 32'h0);
        write_reg(f, list[4 * v + 3], 32'hFFFF_FFFF);
        write_reg(f, list[4 * v + 3], v % 2 ? 32'hFFFF_FFFE : 32'h0000_0001);
      end
    end
    foreach (funcs[i]) foreach (list[k]) read_shadow(funcs[i], list[k], "table");
    collect();
    case_end();
  endtask

  // Interrupts of every vector are pending behind their masks while the
  // table is written back to back, so the unit's own table reads for the
  // messages meet the writes once the masks are cleared by one stream.
  task automatic raise_all();
    foreach (funcs[i]) for (int v = 0; v < VECTORS; v++) tb_top.irq.raise(funcs[i], v);
  endtask

  task automatic write_vector(int func, reg_t list[$], int v);
    write_pair(func, list[4 * v], list[4 * v + 1], msi_addr(func, v));
    write_reg(func, list[4 * v + 2], msi_data(func, v));
  endtask

  task automatic case_msix_pending();
    reg_t list[$];
    case_begin("msix_table_with_messages");
    msix_regs(list);
    foreach (funcs[i])
      for (int v = 0; v < VECTORS; v++) write_reg(funcs[i], list[4 * v + 3], 32'h1);
    foreach (funcs[i]) tb_top.drv.sync(funcs[i]);
    raise_all();
    tb_top.irq.wait_sent();
    foreach (funcs[i]) begin
      set_shadow(funcs[i], REG_MSIX_PBA, 32'h0000_FFFF);
      read_expect(funcs[i], REG_MSIX_PBA, 32'h0000_FFFF, "every vector pending behind its mask");
    end
    collect();

    // message words overwritten, then the right ones, masks cleared
    foreach (funcs[i])
      for (int v = 0; v < VECTORS; v++) begin
        for (int w = 0; w < 3; w++) write_reg(funcs[i], list[4 * v + w], $urandom());
        write_vector(funcs[i], list, v);
      end
    raise_all();
    for (int v = 0; v < VECTORS; v++)
      foreach (funcs[i]) write_reg(funcs[i], list[4 * v + 3], 32'h0);
    foreach (funcs[i]) for (int v = 0; v < VECTORS; v++) write_vector(funcs[i], list, v);
    raise_all();
    tb_top.irq.wait_sent();
    foreach (funcs[i]) tb_top.drv.sync(funcs[i]);
    tb_top.idle(3000);
    foreach (funcs[i]) begin
      set_shadow(funcs[i], REG_MSIX_PBA, 32'h0);
      foreach (list[k]) read_shadow(funcs[i], list[k], "after the messages");
    end
    collect();
    foreach (funcs[i])
      for (int v = 0; v < VECTORS; v++)
        if (irq_waiting(funcs[i], v) != 0)
          fail($sformatf("interrupt of function %0d vector %0d still waiting for its message",
                         funcs[i], v));
    case_end();
  endtask

  // ==========================================================================
  // Command ring set up by back-to-back writes
  // ==========================================================================

  addr_t status_base[MAX_FUNCS];
  int    commands[MAX_FUNCS];

  function automatic reg_t reg_named(int offset);
    reg_t list[$];
    function_regs(list);
    list.push_back(make_reg("CMD_CTRL", REG_CMD_CTRL, ACC_RW, 32'h0000_0001, 0));
    foreach (list[k]) if (list[k].offset == offset) return list[k];
    return list[0];
  endfunction

  function automatic bit [31:0] wait_value(int func, int index);
    return WAIT_VALUE | (func << 16) | index;
  endfunction

  // a WAIT with a status word of its own, or an INV_FUNC every third slot
  function automatic void put_command(int func, addr_t ring, int entries, int slot);
    ebl_cmd_t cmd;
    addr_t    at;
    at = ring + addr_t'(slot % entries) * CMD_BYTES;
    if (commands[func] % 3 == 2) begin
      cmd = tb_top.drv.make_cmd(CMD_INV_FUNC);
    end else begin
      host.write32(status_base[func] + 4 * commands[func], 32'h0);
      cmd = tb_top.drv.make_cmd(CMD_WAIT, 0, status_base[func] + 4 * commands[func],
                                wait_value(func, commands[func]));
    end
    host.write64(at, cmd[63:0]);
    host.write64(at + 8, cmd[127:64]);
    commands[func]++;
  endfunction

  task automatic setup_ring(int func, addr_t ring, int size_log, int tail);
    write_reg(func, reg_named(REG_CMD_CTRL), 32'h0);
    write_reg(func, reg_named(REG_CMD_BASE_LO), ring[31:0]);
    write_reg(func, reg_named(REG_CMD_BASE_HI), ring[63:32]);
    write_reg(func, reg_named(REG_CMD_SIZE), size_log);
    write_reg(func, reg_named(REG_CMD_TAIL), tail);
    write_reg(func, reg_named(REG_CMD_CTRL), 32'h1);
  endtask

  task automatic wait_heads(int want[int], string what);
    foreach (funcs[i]) begin
      bit [31:0] data;
      longint    begun;
      begun = cycle;
      forever begin
        read_word(funcs[i], REG_CMD_HEAD, data);
        if (data == want[funcs[i]]) break;
        if (cycle - begun > POLL_LIMIT) begin
          fail($sformatf("%s: CMD_HEAD of function %0d reads %h, %h wanted after %0d cycles", what,
                         funcs[i], data, want[funcs[i]], POLL_LIMIT));
          break;
        end
        tb_top.idle(50);
      end
    end
  endtask

  // error bit with kind 1, unknown opcode
  localparam bit [31:0] CMD_OPCODE_ERROR = 32'h0000_0003;

  task automatic wait_error(int func);
    bit [31:0] data;
    longint    begun;
    begun = cycle;
    forever begin
      read_word(func, REG_CMD_STATUS, data);
      if (data[0]) break;
      if (cycle - begun > POLL_LIMIT) begin
        fail($sformatf("CMD_STATUS of function %0d reads %h, no error after %0d cycles", func, data,
                       POLL_LIMIT));
        break;
      end
      tb_top.idle(50);
    end
  endtask

  task automatic case_ring();
    addr_t ring[MAX_FUNCS];
    addr_t short_ring[MAX_FUNCS];
    int    want[int];
    int    log_start;

    case_begin("ring_setup");
    log_start = tb_top.rc.ring_log.size();
    foreach (funcs[i]) begin
      int f;
      f = funcs[i];
      commands[f]    = 0;
      ring[f]        = tb_top.drv.alloc_ring((1 << RING_LOG) * CMD_BYTES);
      short_ring[f]  = tb_top.drv.alloc_ring((1 << SHORT_LOG) * CMD_BYTES);
      status_base[f] = tb_top.drv.alloc_ring(4096);
      for (int s = 0; s < FIRST_CMDS; s++) put_command(f, ring[f], 1 << RING_LOG, s);
    end

    // base, size, tail and enable back to back
    foreach (funcs[i]) setup_ring(funcs[i], ring[funcs[i]], RING_LOG, FIRST_CMDS);
    foreach (funcs[i]) want[funcs[i]] = FIRST_CMDS;
    wait_heads(want, "ring set up by one stream");

    // tail moved one command at a time
    foreach (funcs[i]) begin
      for (int s = FIRST_CMDS; s < FIRST_CMDS + SECOND_CMDS; s++)
        put_command(funcs[i], ring[funcs[i]], 1 << RING_LOG, s);
      for (int s = FIRST_CMDS + 1; s <= FIRST_CMDS + SECOND_CMDS; s++)
        write_reg(funcs[i], reg_named(REG_CMD_TAIL), s);
      want[funcs[i]] = FIRST_CMDS + SECOND_CMDS;
    end
    wait_heads(want, "tail written once a command");

    // disabled and moved to a four-entry ring in one stream, then wrapped
    foreach (funcs[i]) begin
      for (int s = 0; s < 3; s++) put_command(funcs[i], short_ring[funcs[i]], 1 << SHORT_LOG, s);
      setup_ring(funcs[i], short_ring[funcs[i]], SHORT_LOG, 3);
      want[funcs[i]] = 3;
    end
    wait_heads(want, "ring moved by one stream");
    foreach (funcs[i]) begin
      for (int s = 3; s < 6; s++) put_command(funcs[i], short_ring[funcs[i]], 1 << SHORT_LOG, s);
      for (int s = 4; s <= 6; s++) write_reg(funcs[i], reg_named(REG_CMD_TAIL), s % 4);
      want[funcs[i]] = 2;
    end
    wait_heads(want, "wrapped ring");

    // an unknown opcode stops each ring, and only a write of bit 0 clears it
    foreach (funcs[i]) begin
      addr_t at;
      at = short_ring[funcs[i]] + 2 * CMD_BYTES;
      host.write64(at, 64'h0);
      host.write64(at + 8, 64'h0);
      write_reg(funcs[i], reg_named(REG_CMD_TAIL), 3);
    end
    foreach (funcs[i]) wait_error(funcs[i]);
    foreach (funcs[i]) begin
      write_raw(funcs[i], REG_CMD_STATUS, 32'h0);
      write_raw(funcs[i], REG_CMD_STATUS, 32'hFFFF_FFFE);
      write_raw(funcs[i], REG_CMD_STATUS, 32'hFFFF_FFFF, 4'hE);
      read_expect(funcs[i], REG_CMD_STATUS, CMD_OPCODE_ERROR,
                  "behind writes without bit 0, CMD_STATUS");
      read_expect(funcs[i], REG_CMD_HEAD, 32'h2, "at the error, CMD_HEAD");
    end
    collect();
    foreach (funcs[i]) begin
      put_command(funcs[i], short_ring[funcs[i]], 1 << SHORT_LOG, 2);
      write_raw(funcs[i], REG_CMD_STATUS, 32'h1, 4'h1);
      read_expect(funcs[i], REG_CMD_STATUS, 32'h0, "right after the clear, CMD_STATUS");
      want[funcs[i]] = 3;
    end
    collect();
    wait_heads(want, "ring resumed by the clear");
    tb_top.idle(500);

    // every WAIT wrote its status exactly once
    foreach (funcs[i]) begin
      int f;
      f = funcs[i];
      for (int c = 0; c < commands[f]; c++) begin
        addr_t at;
        int    writes;
        if (c % 3 == 2) continue;
        at     = status_base[f] + 4 * c;
        writes = 0;
        for (int l = log_start; l < tb_top.rc.ring_log.size(); l++)
          if ({tb_top.rc.ring_log[l].addr[63:2], 2'b00} == at) writes++;
        if (writes != 1)
          fail($sformatf("WAIT %0d of function %0d wrote its status %0d times", c, f, writes));
        if (host.read32(at) != wait_value(f, c))
          fail($sformatf("WAIT %0d of function %0d status reads %h, expected %h", c, f,
                         host.read32(at), wait_value(f, c)));
      end
      read_expect(f, REG_CMD_STATUS, 32'h0, "ring without error, CMD_STATUS");
      write_reg(f, reg_named(REG_CMD_CTRL), 32'h0);
      read_expect(f, REG_CMD_HEAD, 32'h0, "ring disabled, CMD_HEAD");
    end
    collect();
    case_end();
  endtask

  // ==========================================================================
  // Function reset in the middle of a stream
  // ==========================================================================

  task automatic case_flr(int func);
    reg_t      list[$];
    reg_t      stream_regs[$];
    bit [31:0] stream_data[$];
    longint    edges[$];
    longint    took;
    longint    req_edge;
    int        taken_before;
    int        taken_during;
    int        taken_after;
    int        first_after;

    case_begin($sformatf("flr_in_stream_f%0d", func));
    allow_event_of(func, ERR_UNMAPPED_WR);
    allow_event_of(func, ERR_UR_REQUEST);
    regs_of(func, list);
    for (int n = 0; n < FLR_ROUNDS; n++)
      foreach (list[k]) begin
        stream_regs.push_back(list[k]);
        stream_data.push_back(draw(list[k]));
      end
    take_edges[func].delete();
    recording = 1;
    foreach (stream_regs[i]) write_reg(func, stream_regs[i], stream_data[i]);

    // a quarter of the stream taken, then the reset
    while (take_edges[func].size() < stream_regs.size() / 4) @(posedge tb_top.clk);
    req_edge   = clock_edges;
    done_edge  = -1;
    reset_func = func;
    tb_top.ctl.flr(func, took, 200000, 1);
    while (done_edge < 0) @(posedge tb_top.clk);
    reset_func = -1;
    tb_top.drv.forget_function(func);
    while (tb_top.drv.posted_waiting(func) != 0) @(posedge tb_top.clk);
    tb_top.idle(4);
    recording = 0;
    edges = take_edges[func];

    // writes taken from the flr_done cycle on are served again
    taken_before = 0;
    taken_during = 0;
    taken_after  = 0;
    first_after  = -1;
    foreach (edges[i]) begin
      if (edges[i] <= req_edge) begin
        taken_before++;
      end else if (edges[i] < done_edge) begin
        taken_during++;
      end else begin
        if (first_after < 0) first_after = i;
        taken_after++;
      end
    end
    note($sformatf("function %0d reset in %0d cycles, writes %0d before, %0d during, %0d after",
                   func, took, taken_before, taken_during, taken_after));
    if (taken_during == 0)
      fail($sformatf("no write of function %0d was taken during its reset", func));
    load_resets(func);
    if (first_after >= 0)
      for (int i = first_after; i < stream_regs.size(); i++)
        shadow[func][stream_regs[i].offset] = after_write(func, stream_regs[i], stream_data[i],
                                                          4'hF);
    foreach (list[k]) read_shadow(func, list[k], "after flr_done");

    // the other functions and the PF globals untouched
    foreach (funcs[i]) begin
      reg_t others[$];
      if (funcs[i] == func) continue;
      regs_of(funcs[i], others);
      foreach (others[k])
        if (others[k].access != ACC_RO)
          read_shadow(funcs[i], others[k], $sformatf("after the reset of function %0d", func));
    end
    collect();
    tb_top.idle(400);
    read_expect(func, REG_ERR_STATUS, 32'h0, "after flr_done and the dropped writes, ERR_STATUS");
    collect();
    case_end();
  endtask

  // ==========================================================================
  // Rate of one function's writes to one register
  // ==========================================================================

  // Register writes leave at one DW a cycle, also to one unit, so the
  // writes of one register are taken at that rate once the posted store of
  // the function is full. The MSI-X unit may take them only every second
  // cycle beside its messages. RATE_START covers the first cycles.
  task automatic measure_rate(int func, string name, int offset, bit [31:0] value,
                              int cycles_each = 1);
    longint span;
    real    rate;
    tb_top.drv.sync(func);
    take_edges[func].delete();
    low_edges = 0;
    recording = 1;
    for (int n = 0; n < RATE_WRITES; n++) write_raw(func, offset, value);
    while (take_edges[func].size() < 1) @(posedge tb_top.clk);
    counting = 1;
    while (take_edges[func].size() < RATE_WRITES) @(posedge tb_top.clk);
    counting  = 0;
    recording = 0;
    span = take_edges[func][RATE_WRITES - 1] - take_edges[func][0] + 1;
    rate = real'(RATE_WRITES) / real'(span);
    $display("EBL_MEASURE reg_stream_%s %.3f writes a cycle, rx_ready low in %0d of %0d cycles",
             name, rate, low_edges, span);
    if (span > cycles_each * RATE_WRITES + RATE_START)
      fail($sformatf("%0d writes of %s by function %0d taken in %0d cycles, over the %0d allowed",
                     RATE_WRITES, name, func, span, cycles_each * RATE_WRITES + RATE_START));
    tb_top.drv.sync(func);
  endtask

  task automatic case_rate();
    int messages;
    case_begin("write_rate");
    measure_rate(vf_a, "err_status", REG_ERR_STATUS, 32'h0);
    measure_rate(vf_a, "pasid_base_hi", REG_PASID_BASE_HI, shadow[vf_a][REG_PASID_BASE_HI]);
    measure_rate(vf_a, "flt_head", REG_FLT_HEAD, shadow[vf_a][REG_FLT_HEAD]);
    measure_rate(vf_a, "msix0_ctrl", int'(REG_MSIX_TABLE) + MSIX_CTRL,
                 shadow[vf_a][int'(REG_MSIX_TABLE) + MSIX_CTRL]);
    measure_rate(0, "tag_quota", int'(REG_TAG_QUOTA) + 4 * vf_a,
                 shadow[0][int'(REG_TAG_QUOTA) + 4 * vf_a]);
    measure_rate(0, "drr_weight", int'(REG_DRR_WEIGHT) + 4 * vf_a,
                 shadow[0][int'(REG_DRR_WEIGHT) + 4 * vf_a]);
    measure_rate(0, "win_timeout", REG_WIN_TIMEOUT, shadow[0][REG_WIN_TIMEOUT]);

    // messages of the PF and the VF granted all through the stream
    for (int n = 0; n < RATE_WRITES; n++) begin
      tb_top.irq.raise(0, n % VECTORS);
      tb_top.irq.raise(vf_a, n % VECTORS);
    end
    messages = tb_top.rc.msix_log.size();
    measure_rate(vf_a, "msix0_data_beside_messages", int'(REG_MSIX_TABLE) + 8, msi_data(vf_a, 0),
                 2);
    messages = tb_top.rc.msix_log.size() - messages;
    note($sformatf("%0d messages sent during the stream", messages));
    if (messages < RATE_WRITES / 8)
      fail($sformatf("only %0d messages sent beside the MSI-X table writes", messages));
    tb_top.irq.wait_sent();
    tb_top.idle(2000);
    case_end();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    tb_top.test_name = "test_register_stream";
    tb_top.start(60, 300, TIMEOUT);
    vf_a  = tb_top.NF > 1 ? 1 : 0;
    vf_b  = tb_top.NF > 2 ? tb_top.NF - 1 : vf_a;
    funcs = '{0};
    if (vf_a != 0) funcs.push_back(vf_a);
    if (vf_b != vf_a) funcs.push_back(vf_b);
    if (funcs.size() < 3) fail("the register stream test needs two VFs");
    foreach (funcs[i]) load_resets(funcs[i]);

    // the controller starts a TLP in every segment it can
    rx_gap_pct  = 0;
    rx_idle_pct = 0;

    case_last_value();
    case_byte_merge();
    case_read_after_write();
    case_interleaved();
    case_err_status();
    case_err_lost();
    case_msix();
    case_msix_pending();
    case_ring();
    case_flr(vf_b);
    case_rate();
    tb_top.finish_test();
  end

endmodule
