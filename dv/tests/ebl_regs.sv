// ============================================================================
// ebl_regs.sv : function registers, isolation, link-down start and FLR
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam bit [31:0] TIMEOUT  = 32'h0000_1000;
  localparam int        PASID    = 1;
  localparam addr_t     WINDOW   = 64'h1_0000;
  localparam int        LINK_LOW = 4000;

  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1C
  } access_e;

  // one register: writable or clearable bits, reset value, clamp range
  typedef struct {
    string     name;
    int        offset;
    access_e   access;
    bit [31:0] mask;
    bit [31:0] reset;
    bit        check_reset;
    int        low;
    int        high;
    bit        clamped;
  } reg_t;

  int        funcs[$];
  int        vf_a;
  int        vf_b;
  int        case_errors;
  string     case_name;
  bit [31:0] shadow[int][int];
  addr_t     base[MAX_FUNCS];
  int        block_count;

  // ==========================================================================
  // Case bookkeeping
  // ==========================================================================

  task automatic case_begin(string name);
    case_name   = name;
    case_errors = error_count;
    note($sformatf("case %s", name));
  endtask

  task automatic case_end();
    $display("EBL_CASE %s %s", case_name, error_count == case_errors ? "PASS" : "FAIL");
  endtask

  // ==========================================================================
  // Register tables
  // ==========================================================================

  function automatic reg_t make_reg(string name, int offset, access_e access, bit [31:0] mask,
                                    bit [31:0] reset, bit check_reset = 1, int low = 0,
                                    int high = -1, bit clamped = 0);
    reg_t r;
    r.name        = name;
    r.offset      = offset;
    r.access      = access;
    r.mask        = mask;
    r.reset       = reset;
    r.check_reset = check_reset;
    r.low         = low;
    r.high        = high;
    r.clamped     = clamped;
    return r;
  endfunction

  // Registers whose out-of-range values are not defined to read back carry a
  // range without clamping, and the test writes only values inside it.
  function automatic void function_regs(ref reg_t list[$]);
    list.delete();
    list.push_back(make_reg("FUNC_ID", REG_FUNC_ID, ACC_RO, 32'h0, 0, 0));
    list.push_back(make_reg("PASID_BASE_LO", REG_PASID_BASE_LO, ACC_RW, 32'hFFFF_F000, 0));
    list.push_back(make_reg("PASID_BASE_HI", REG_PASID_BASE_HI, ACC_RW, 32'hFFFF_FFFF, 0));
    list.push_back(make_reg("PASID_SIZE", REG_PASID_SIZE, ACC_RW, 32'h0000_001F, 0, 1, 0, 20));
    list.push_back(make_reg("CMD_BASE_LO", REG_CMD_BASE_LO, ACC_RW, 32'hFFFF_FFC0, 0));
    list.push_back(make_reg("CMD_BASE_HI", REG_CMD_BASE_HI, ACC_RW, 32'hFFFF_FFFF, 0));
    list.push_back(make_reg("CMD_SIZE", REG_CMD_SIZE, ACC_RW, 32'h0000_000F, 2, 1, 2, 12));
    list.push_back(make_reg("CMD_HEAD", REG_CMD_HEAD, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("CMD_TAIL", REG_CMD_TAIL, ACC_RW, 32'h0000_0FFF, 0));
    list.push_back(make_reg("CMD_STATUS", REG_CMD_STATUS, ACC_W1C, 32'h0000_0001, 0));
    list.push_back(make_reg("CMD_CTRL", REG_CMD_CTRL, ACC_RW, 32'h0000_0001, 0));
    list.push_back(make_reg("FLT_BASE_LO", REG_FLT_BASE_LO, ACC_RW, 32'hFFFF_FFC0, 0));
    list.push_back(make_reg("FLT_BASE_HI", REG_FLT_BASE_HI, ACC_RW, 32'hFFFF_FFFF, 0));
    list.push_back(make_reg("FLT_SIZE", REG_FLT_SIZE, ACC_RW, 32'h0000_000F, 2, 1, 2, 12));
    list.push_back(make_reg("FLT_HEAD", REG_FLT_HEAD, ACC_RW, 32'h0000_0FFF, 0));
    list.push_back(make_reg("FLT_TAIL", REG_FLT_TAIL, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("FLT_STATUS", REG_FLT_STATUS, ACC_W1C, 32'h0000_0001, 0));
    list.push_back(make_reg("FLT_CTRL", REG_FLT_CTRL, ACC_RW, 32'h0000_0F03, 0));
    list.push_back(make_reg("ERR_STATUS", REG_ERR_STATUS, ACC_W1C, 32'h0000_1FFE, 0));
    list.push_back(make_reg("ERR_FIRST", REG_ERR_FIRST, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("ERR_LOST", REG_ERR_LOST, ACC_W1C, 32'h0000_0001, 0));
    list.push_back(make_reg("ERR_HDR0", REG_ERR_HDR0, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("ERR_HDR1", REG_ERR_HDR1, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("ERR_HDR2", REG_ERR_HDR2, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("ERR_HDR3", REG_ERR_HDR3, ACC_RO, 32'h0, 0));
  endfunction

  function automatic void msix_regs(ref reg_t list[$]);
    list.delete();
    for (int v = 0; v < VECTORS; v++) begin
      int at;
      at = int'(REG_MSIX_TABLE) + 16 * v;
      list.push_back(make_reg($sformatf("MSIX%0d_ADDR_LO", v), at, ACC_RW, 32'hFFFF_FFFC, 0, 0));
      list.push_back(make_reg($sformatf("MSIX%0d_ADDR_HI", v), at + 4, ACC_RW, 32'hFFFF_FFFF, 0, 0));
      list.push_back(make_reg($sformatf("MSIX%0d_DATA", v), at + 8, ACC_RW, 32'hFFFF_FFFF, 0, 0));
      list.push_back(make_reg($sformatf("MSIX%0d_CTRL", v), at + 12, ACC_RW, 32'h0000_0001, 1));
    end
    list.push_back(make_reg("MSIX_PBA_LO", REG_MSIX_PBA, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("MSIX_PBA_HI", int'(REG_MSIX_PBA) + 4, ACC_RO, 32'h0, 0));
  endfunction

  function automatic void global_regs(ref reg_t list[$]);
    list.delete();
    list.push_back(make_reg("CPL_TIMEOUT", REG_CPL_TIMEOUT, ACC_RW, 32'hFFFF_FFF8,
                            CPL_TIMEOUT_RESET, 0, 'h400, 'h7FFF_FFFF));
    foreach (funcs[i]) begin
      int f;
      f = funcs[i];
      list.push_back(make_reg($sformatf("DRR_WEIGHT%0d", f), int'(REG_DRR_WEIGHT) + 4 * f, ACC_RW,
                              32'h0000_FFFF, 512, 1, 64, 'hFFFF));
      list.push_back(make_reg($sformatf("TAG_QUOTA%0d", f), int'(REG_TAG_QUOTA) + 4 * f, ACC_RW,
                              32'h0000_03FF, tb_top.NUM_TAGS / 4, 1, 32, tb_top.NUM_TAGS, 1));
      list.push_back(make_reg($sformatf("BLK_QUOTA%0d", f), int'(REG_BLK_QUOTA) + 4 * f, ACC_RW,
                              32'h0000_0FFF, block_count / 4, 1, 64, block_count, 1));
      list.push_back(make_reg($sformatf("DESC_QUOTA%0d", f), int'(REG_DESC_QUOTA) + 4 * f, ACC_RW,
                              32'h0000_01FF, 64, 1, 1, 256, 1));
      list.push_back(make_reg($sformatf("WLINE_QUOTA%0d", f), int'(REG_WLINE_QUOTA) + 4 * f,
                              ACC_RW, 32'h0000_01FF, 64, 1, 32, 256, 1));
    end
  endfunction

  // ==========================================================================
  // Access helpers
  // ==========================================================================

  function automatic bit [31:0] byte_mask(bit [3:0] be);
    bit [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8 * b +: 8] = be[b] ? 8'hFF : 8'h00;
    return mask;
  endfunction

  // register value after a write
  function automatic bit [31:0] after_write(int func, reg_t r, bit [31:0] old, bit [31:0] data,
                                            bit [3:0] be);
    bit [31:0] lanes;
    bit [31:0] value;
    lanes = byte_mask(be);

    // ring indices are masked to the ring size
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

  // a write whose result stays inside an unclamped range
  function automatic bit in_range(reg_t r, bit [31:0] value);
    if (r.high < 0 || r.clamped) return 1;
    return int'(value) >= r.low && int'(value) <= r.high;
  endfunction

  task automatic read_reg(int func, int offset, output bit [31:0] data, output int status);
    tb_top.drv.mmio_read(func, 0, offset, data, status);
  endtask

  task automatic check_reg(int func, reg_t r, bit [31:0] want, string what);
    bit [31:0] data;
    int        status;
    read_reg(func, r.offset, data, status);
    if (status != CPL_SC)
      fail($sformatf("%s: %s of function %0d answered status %0d", what, r.name, func, status));
    else if (data !== want)
      fail($sformatf("%s: %s of function %0d reads %h, expected %h", what, r.name, func, data,
                     want));
  endtask

  task automatic expect_ur_read(int func, int bar, int offset, string what);
    bit [31:0] data;
    int        status;
    expect_event(func < tb_top.NF ? func : 0, ERR_UR_REQUEST);
    tb_top.drv.mmio_read(func, bar, offset, data, status);
    if (status != CPL_UR)
      fail($sformatf("%s: function %0d BAR%0d offset %h answered status %0d, expected UR", what,
                     func, bar, offset, status));
  endtask

  task automatic unmapped_write(int func, int offset, bit [31:0] data);
    expect_event(func, ERR_UNMAPPED_WR);
    tb_top.drv.mmio_write(func, 0, offset, data);
  endtask

  // every function's copy of a list against the shadow
  task automatic check_all(reg_t list[$], int only_func, string what);
    foreach (funcs[i]) begin
      if (only_func >= 0 && funcs[i] != only_func) continue;
      foreach (list[k]) check_reg(funcs[i], list[k], shadow[funcs[i]][list[k].offset], what);
    end
  endtask

  task automatic load_resets(reg_t list[$], int func);
    foreach (list[k]) shadow[func][list[k].offset] = list[k].reset;
  endtask

  // ==========================================================================
  // Link held low from reset
  // ==========================================================================

  task automatic case_link_low_start();
    ebl_axi_req reads[$];
    ebl_axi_req writes[$];
    longint     tlps;
    longint     wait_cycles;
    bit         opened;

    case_begin("link_low_from_reset");
    tb_top.ctl.link = 1'b0;
    honour_avail = 0;
    tb_top.reset_block();
    tlps = tb_top.ctl.tx_tlps;
    foreach (funcs[i]) begin
      reads.push_back(tb_top.dma.read(i, 64'h1000 * (i + 1), 0, funcs[i], PASID));
      writes.push_back(tb_top.dma.write(16 + i, 64'h1_0000 * (i + 1), 0, funcs[i], PASID));
    end

    // nothing usable while the reset quarantine runs from the reset value
    wait_cycles = tb_top.full ? QUAR_TICKS * (CPL_TIMEOUT_RESET / TIMEOUT_TICKS) + 2000 : LINK_LOW;
    opened = 0;
    for (longint c = 0; c < wait_cycles; c++) begin
      bit closed;
      @(posedge tb_top.clk);
      closed = cycle - tb_top.reset_end_cycle < QUAR_TICKS * (CPL_TIMEOUT_RESET / TIMEOUT_TICKS) - 8;
      if (closed && (tb_top.s_axi_arready || tb_top.s_axi_awready))
        fail($sformatf("AXI address ready %0d cycles after reset with the link down", c));
      if (closed && (tb_top.dma_rd_avail !== '0 || tb_top.dma_wr_avail !== '0)) begin
        if (!opened)
          fail($sformatf("function available %0d cycles after reset with the link down: rd %h wr %h",
                         c, tb_top.dma_rd_avail, tb_top.dma_wr_avail));
        opened = 1;
      end
      if (tb_top.tx_valid) begin
        fail($sformatf("TLP sent %0d cycles after reset with the link down", c));
        break;
      end

      // a link that never came up never fell, so no function reset runs
      if (tb_top.flr_done !== '0) begin
        fail($sformatf("flr_done %h %0d cycles after reset with the link down from reset",
                       tb_top.flr_done, c));
        break;
      end
    end
    if (tb_top.ctl.tx_tlps != tlps) fail("TLPs left the block with the link down");

    // past the quarantine every request is answered SLVERR without a TLP
    if (tb_top.full) begin
      longint tick;
      longint opened_after;
      tick         = CPL_TIMEOUT_RESET / TIMEOUT_TICKS;
      opened_after = tb_top.addr_ready_cycle - tb_top.reset_end_cycle;
      if (tb_top.addr_ready_cycle < 0 || opened_after < QUAR_TICKS * tick ||
          opened_after > (QUAR_TICKS + 1) * tick + 1000)
        fail($sformatf("AXI address ready %0d cycles after reset, expected 17 ticks of %0d",
                       opened_after, tick));
      foreach (reads[i]) begin
        longint limit;
        limit = cycle + 5000;
        while (!reads[i].done && cycle < limit) @(posedge tb_top.clk);
        while (!writes[i].done && cycle < limit) @(posedge tb_top.clk);
        if (!reads[i].done || !writes[i].done)
          fail($sformatf("function %0d: DMA with the link down not answered after the quarantine",
                         funcs[i]));
      end
      if (tb_top.ctl.tx_tlps != tlps) fail("TLPs left the block with the link down");
    end

    // the link comes up and the driver restarts the quarantine twice
    tb_top.ctl.set_link(1);
    tb_top.idle(50);
    tb_top.set_timeout(TIMEOUT);
    tb_top.idle(int'(3 * TIMEOUT / TIMEOUT_TICKS));
    tb_top.set_timeout(TIMEOUT);
    late_cycles = 3 * timeout_cycles / 2;
    if (tb_top.full) tb_top.drv.sync(0);
    else tb_top.wait_quarantine();
    honour_avail = 1;
    tb_top.dma.wait_idle(4 * timeout_cycles);
    foreach (reads[i])
      if (!reads[i].done) fail($sformatf("read %s never answered", reads[i].sprint()));

    // requests taken after the link came up fault on the empty PASID table
    foreach (funcs[i]) tb_top.drv.reg_write(funcs[i], REG_FLT_STATUS, 32'h1);
    foreach (funcs[i]) tb_top.drv.sync(funcs[i]);
    case_end();
  endtask

  // ==========================================================================
  // Reset values, read-back, reserved bits
  // ==========================================================================

  task automatic case_reset_values();
    reg_t      list[$];
    bit [31:0] data;

    case_begin("reset_values");
    function_regs(list);
    foreach (funcs[i]) begin
      int f;
      f = funcs[i];
      load_resets(list, f);
      shadow[f][REG_FUNC_ID] = {16'(VERSION), 2'b00, 6'(tb_top.NF - 1), 2'b00, 6'(f)};
      foreach (list[k]) if (list[k].check_reset) check_reg(f, list[k], list[k].reset, "reset");
      tb_top.drv.reg_read(f, REG_FUNC_ID, data);
      if (data != {16'(VERSION), 2'b00, 6'(tb_top.NF - 1), 2'b00, 6'(f)})
        fail($sformatf("FUNC_ID of function %0d reads %h", f, data));
      tb_top.drv.reg_read(f, REG_DMA_STATUS, data);
      if (data[28:0] != 0)
        fail($sformatf("DMA_STATUS of idle function %0d reads %h", f, data));
      tb_top.drv.reg_write(f, REG_DMA_STATUS, 32'hFFFF_FFFF);
      tb_top.drv.reg_read(f, REG_DMA_STATUS, data);
      if (data[29:0] != 0)
        fail($sformatf("DMA_STATUS of idle function %0d reads %h after a write", f, data));
    end
    msix_regs(list);
    foreach (funcs[i]) begin
      load_resets(list, funcs[i]);
      foreach (list[k])
        if (list[k].check_reset) check_reg(funcs[i], list[k], list[k].reset, "reset");
    end
    global_regs(list);
    load_resets(list, 0);
    check_reg(0, list[0], TIMEOUT, "after the driver's write");
    shadow[0][list[0].offset] = TIMEOUT;
    foreach (list[k]) if (k > 0) check_reg(0, list[k], list[k].reset, "reset");
    tb_top.drv.reg_write(0, REG_GLOBAL_STATUS, 32'hFFFF_FFFE);
    tb_top.drv.reg_read(0, REG_GLOBAL_STATUS, data);
    if (data[0] !== 1'b1 || data[1] !== 1'b0 || data[31:3] !== '0)
      fail($sformatf("GLOBAL_STATUS reads %h with the link up and no reset running", data));
    case_end();
  endtask

  // The command ring must never see a tail ahead of its head while it is
  // enabled, or it fetches from whatever base the test wrote last.
  task automatic ring_guard(int func, reg_t r, bit [31:0] want);
    bit ring_on;
    ring_on = shadow[func].exists(REG_CMD_CTRL) && shadow[func][REG_CMD_CTRL][0];
    if (ring_on && (r.offset == REG_CMD_TAIL || r.offset == REG_CMD_BASE_LO ||
                    r.offset == REG_CMD_BASE_HI || r.offset == REG_CMD_SIZE)) begin
      tb_top.drv.mmio_write(func, 0, REG_CMD_CTRL, 32'h0);
      shadow[func][REG_CMD_CTRL] = 0;
    end
    if (r.offset == REG_CMD_CTRL && want[0] && shadow[func][REG_CMD_TAIL] != 0) begin
      tb_top.drv.mmio_write(func, 0, REG_CMD_TAIL, 32'h0);
      shadow[func][REG_CMD_TAIL] = 0;
    end
  endtask

  task automatic write_check(int func, reg_t r, bit [31:0] data, bit [3:0] be, string what);
    bit [31:0] want;
    want = after_write(func, r, shadow[func][r.offset], data, be);
    if (!in_range(r, want)) return;
    if (func < MAX_FUNCS && r.offset < 'h800) ring_guard(func, r, want);
    tb_top.drv.mmio_write(func, 0, r.offset, data, be);
    shadow[func][r.offset] = want;
    check_reg(func, r, want, what);
  endtask

  // full-word writes, reserved bits, read-only registers ignoring writes
  task automatic case_readback(string name, reg_t list[$], int only_func);
    bit [31:0] patterns[3];
    case_begin(name);
    patterns = '{32'hFFFF_FFFF, 32'hA5A5_5A5A, 32'h0000_0000};
    foreach (funcs[i]) begin
      int f;
      f = funcs[i];
      if (only_func >= 0 && f != only_func) continue;
      foreach (list[k]) begin
        if (list[k].access == ACC_W1C) continue;
        foreach (patterns[p]) begin
          bit [31:0] value;
          value = patterns[p] ^ (32'h0101_0101 * (f + 1));
          if (list[k].high >= 0 && !list[k].clamped)
            value = (value & list[k].mask) % (list[k].high - list[k].low + 1) + list[k].low;
          write_check(f, list[k], value, 4'hF, "read-back");
        end
      end
    end
    check_all(list, only_func, "read-back of every function");
    case_end();
  endtask

  // single-byte writes to each byte of each register
  task automatic case_byte_writes(string name, reg_t list[$], int only_func);
    case_begin(name);
    foreach (funcs[i]) begin
      int f;
      f = funcs[i];
      if (only_func >= 0 && f != only_func) continue;
      foreach (list[k]) begin
        if (list[k].access == ACC_W1C) continue;
        for (int b = 0; b < 4; b++) begin
          bit [31:0] data;
          data = 32'h3C5A_A5C3 ^ (32'h1111_1111 * (b + f));
          if (list[k].high >= 0 && !list[k].clamped)
            data = {4{8'(((shadow[f][list[k].offset] >> (8 * b)) & 8'hFF) ^ 8'h01)}};
          write_check(f, list[k], data, 4'(1 << b), $sformatf("byte %0d write", b));
        end
      end
    end
    check_all(list, only_func, "after byte writes of every function");
    case_end();
  endtask

  // quotas read back clamped to their range
  task automatic case_quota_clamp();
    reg_t list[$];
    case_begin("quota_clamp");
    global_regs(list);
    foreach (list[k]) begin
      if (!list[k].clamped) continue;
      write_check(0, list[k], 32'h0, 4'hF, "below the range");
      write_check(0, list[k], 32'hFFFF_FFFF, 4'hF, "above the range");
      write_check(0, list[k], list[k].reset, 4'hF, "back to reset");
    end
    case_end();
  endtask

  // ==========================================================================
  // MSI-X vector control
  // ==========================================================================

  task automatic case_vector_mask();
    reg_t list[$];
    case_begin("msix_vector_control_bytes");
    msix_regs(list);
    foreach (funcs[i]) begin
      int   f;
      reg_t r;
      f = funcs[i];
      r = list[4 * 5 + 3];
      write_check(f, r, 32'h0000_0001, 4'hF, "mask set");
      write_check(f, r, 32'hFFFF_FFFE, 4'hE, "upper bytes only, mask must stay");
      write_check(f, r, 32'hFFFF_FF00, 4'h1, "byte 0 clears the mask");
      for (int b = 1; b < 4; b++)
        write_check(f, r, 32'hFFFF_FFFF, 4'(1 << b), $sformatf("byte %0d only, mask stays clear", b));
      write_check(f, r, 32'h0000_00FF, 4'h1, "byte 0 sets the mask");
    end
    check_all(list, -1, "vector control of every function");
    case_end();
  endtask

  // ==========================================================================
  // Two-DW accesses
  // ==========================================================================

  task automatic case_two_dw();
    bit [31:0] data;
    int        status;
    case_begin("two_dw_access");
    foreach (funcs[i]) begin
      int        f;
      bit [63:0] value;
      f     = funcs[i];
      value = 64'h0000_00AB_CDE0_0000 + (64'(f) << 40) + (64'(f) << 12);
      tb_top.drv.mmio_write64(f, 0, REG_PASID_BASE_LO, value);
      shadow[f][REG_PASID_BASE_LO] = value[31:0] & 32'hFFFF_F000;
      shadow[f][REG_PASID_BASE_HI] = value[63:32];
      tb_top.drv.mmio_read(f, 0, REG_PASID_BASE_LO, data, status, 8);
      if (status != CPL_SC || tb_top.drv.last_reply == null ||
          tb_top.drv.last_reply.payload.size() != 2 ||
          tb_top.drv.last_reply.payload[0] != shadow[f][REG_PASID_BASE_LO] ||
          tb_top.drv.last_reply.payload[1] != shadow[f][REG_PASID_BASE_HI])
        fail($sformatf("two-DW PASID_BASE of function %0d: status %0d, %s", f, status,
                       tb_top.drv.last_reply == null ? "no reply" : tb_top.drv.last_reply.sprint()));
    end
    case_end();
  endtask

  // ==========================================================================
  // VF isolation and unmapped offsets
  // ==========================================================================

  task automatic case_isolation();
    reg_t      list[$];
    int        globals[$];
    bit [31:0] data;
    case_begin("vf_isolation");
    globals = '{'h800, 'h804, 'h900, 'hA00, 'hB00, 'hC00, 'hD00, 'hD00 + 4 * 63, 'hFFC};
    foreach (funcs[i]) begin
      if (funcs[i] == 0) continue;
      foreach (globals[g]) expect_ur_read(funcs[i], 0, globals[g], "PF global from a VF");
      unmapped_write(funcs[i], REG_CPL_TIMEOUT, 32'h0000_0800);
      unmapped_write(funcs[i], int'(REG_DESC_QUOTA) + 4 * funcs[i], 32'h0000_0001);
      tb_top.drv.sync(funcs[i]);
    end
    global_regs(list);
    check_all(list, 0, "PF globals after VF writes");

    // offsets next to the mapped ones
    foreach (funcs[i]) begin
      int holes[$];
      holes = '{'h004, 'h01C, 'h030, 'h044, 'h10C, 'h21C, 'h31C, 'h400, 'h1100, 'h1808, 'h17FC};
      foreach (holes[h]) expect_ur_read(funcs[i], 0, holes[h], "unmapped register");
      expect_ur_read(funcs[i], 2, 'h040, "BAR2 past the doorbells");
      expect_ur_read(funcs[i], 2, 'hFFC, "end of BAR2");
    end
    if (tb_top.NF < MAX_FUNCS) expect_ur_read(tb_top.NF, 0, REG_FUNC_ID, "function above NUM_VFS");
    tb_top.settle();

    // a missing event is reported only after the event bound
    tb_top.idle(int'(timeout_cycles + drain_bound) + 600);
    foreach (funcs[i]) clear_errors(funcs[i]);
    case_end();
  endtask

  task automatic clear_errors(int func);
    tb_top.drv.reg_write(func, REG_ERR_STATUS, 32'hFFFF_FFFF);
    tb_top.drv.reg_write(func, REG_ERR_LOST, 32'hFFFF_FFFF);
    tb_top.drv.sync(func);
  endtask

  `include "ebl_regs_status.svh"

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    reg_t list[$];

    tb_top.test_name = "regs";
    latency_min = 60;
    latency_max = 300;
    late_cycles = 3 * CPL_TIMEOUT_RESET / 2;
    block_count = tb_top.RDBUF_BYTES / BLK_BYTES;
    funcs = '{0};
    vf_a = tb_top.NF > 1 ? 1 : 0;
    vf_b = tb_top.NF > 2 ? tb_top.NF - 1 : vf_a;
    if (vf_a != 0) funcs.push_back(vf_a);
    if (vf_b != vf_a) funcs.push_back(vf_b);
    foreach (funcs[i]) base[funcs[i]] = tb_top.drv.alloc_data(WINDOW);

    case_link_low_start();
    case_reset_values();

    function_regs(list);
    foreach (list[k])
      if (list[k].offset == REG_CMD_SIZE || list[k].offset == REG_FLT_SIZE)
        foreach (funcs[i]) write_check(funcs[i], list[k], 32'd12, 4'hF, "ring size for the indices");
    case_readback("function_regs_readback", list, -1);
    case_byte_writes("function_regs_byte_writes", list, -1);
    foreach (list[k])
      if (list[k].access == ACC_RW)
        foreach (funcs[i]) write_check(funcs[i], list[k], list[k].reset, 4'hF, "back to reset");
    msix_regs(list);
    case_readback("msix_table_readback", list, -1);
    case_byte_writes("msix_table_byte_writes", list, -1);
    case_vector_mask();
    global_regs(list);
    case_readback("pf_globals_readback", list, 0);
    case_byte_writes("pf_globals_byte_writes", list, 0);
    case_quota_clamp();
    foreach (list[k]) write_check(0, list[k], k == 0 ? TIMEOUT : list[k].reset, 4'hF, "back to reset");
    case_two_dw();
    case_isolation();
    case_error_logger();
    case_err_lost();
    case_ring_status();
    foreach (funcs[i]) case_flr(funcs[i]);

    tb_top.finish_test();
  end

endmodule
