// ============================================================================
// ebl_regs_status.svh : error logger, ring status and FLR cases
// ============================================================================

  // ==========================================================================
  // Error logger
  // ==========================================================================

  task automatic read_word(int func, int offset, output bit [31:0] data);
    tb_top.drv.reg_read(func, offset, data);
  endtask

  // ERR_STATUS bits of every function against a wanted set
  task automatic check_err_status(bit [31:0] want[int], string what);
    bit [31:0] data;
    foreach (funcs[i]) begin
      read_word(funcs[i], REG_ERR_STATUS, data);
      if (data != want[funcs[i]])
        fail($sformatf("%s: ERR_STATUS of function %0d reads %h, expected %h", what, funcs[i],
                       data, want[funcs[i]]));
    end
  endtask

  task automatic case_error_logger();
    bit [31:0] want[int];
    bit [31:0] data;
    ebl_tlp    first_tlp[int];
    ebl_tlp    reply;

    case_begin("err_status_w1c");
    foreach (funcs[i]) begin
      ebl_tlp tlp;
      int     f;
      f = funcs[i];

      // a UR read first, then an unmapped write
      tlp = tb_top.drv.host_request(1'b0, f, 0, 'h400 + 4 * i, 4);
      expect_event_hdr(f, ERR_UR_REQUEST, tlp.pack());
      tb_top.drv.reads_open++;
      tb_top.drv.send(tlp);
      tb_top.drv.wait_reply(tlp, reply);
      tb_top.drv.reads_open--;
      first_tlp[f] = tlp;
      unmapped_write(f, 'h404, 32'h1234_5678);
      tb_top.drv.sync(f);
      want[f] = (32'h1 << ERR_UR_REQUEST) | (32'h1 << ERR_UNMAPPED_WR);
    end
    tb_top.idle(300);
    check_err_status(want, "after one UR read and one unmapped write each");

    // first-error capture
    foreach (funcs[i]) begin
      int f;
      f = funcs[i];
      read_word(f, REG_ERR_FIRST, data);
      if (data != (32'h8000_0000 | ERR_UR_REQUEST))
        fail($sformatf("ERR_FIRST of function %0d reads %h", f, data));
      for (int d = 0; d < 4; d++) begin
        bit [127:0] hdr;
        hdr = first_tlp[f].pack();
        read_word(f, int'(REG_ERR_HDR0) + 4 * d, data);
        if (data != hdr[32 * d +: 32])
          fail($sformatf("ERR_HDR%0d of function %0d reads %h, expected %h", d, f, data,
                         hdr[32 * d +: 32]));
      end
    end

    // writing 0 changes nothing, nor does a write that misses the set bits' byte
    foreach (funcs[i]) begin
      tb_top.drv.mmio_write(funcs[i], 0, REG_ERR_STATUS, 32'h0000_0000);
      tb_top.drv.mmio_write(funcs[i], 0, REG_ERR_STATUS, 32'hFFFF_FFFF, 4'hE);
    end
    foreach (funcs[i]) tb_top.drv.sync(funcs[i]);
    check_err_status(want, "after writes of 0 and of bytes 1 to 3");

    // one bit of one function
    tb_top.drv.mmio_write(vf_a, 0, REG_ERR_STATUS, 32'h1 << ERR_UNMAPPED_WR, 4'h1);
    tb_top.drv.sync(vf_a);
    want[vf_a] = 32'h1 << ERR_UR_REQUEST;
    check_err_status(want, "after clearing UNMAPPED_WR of one VF");
    read_word(vf_a, REG_ERR_FIRST, data);
    if (data != (32'h8000_0000 | ERR_UR_REQUEST))
      fail($sformatf("ERR_FIRST of function %0d lost after clearing another code: %h", vf_a, data));

    // clearing the captured code clears ERR_FIRST, and the next error is taken
    tb_top.drv.mmio_write(vf_a, 0, REG_ERR_STATUS, 32'h1 << ERR_UR_REQUEST);
    tb_top.drv.sync(vf_a);
    want[vf_a] = 0;
    check_err_status(want, "after clearing the captured code of one VF");
    read_word(vf_a, REG_ERR_FIRST, data);
    if (data[31]) fail($sformatf("ERR_FIRST of function %0d still valid: %h", vf_a, data));
    unmapped_write(vf_a, 'h408, 32'h0);
    tb_top.drv.sync(vf_a);
    tb_top.idle(300);
    read_word(vf_a, REG_ERR_FIRST, data);
    if (data != (32'h8000_0000 | ERR_UNMAPPED_WR))
      fail($sformatf("ERR_FIRST of function %0d after a new error reads %h", vf_a, data));
    want[vf_a] = 32'h1 << ERR_UNMAPPED_WR;
    check_err_status(want, "after a new error of one VF");

    foreach (funcs[i]) clear_errors(funcs[i]);
    foreach (funcs[i]) want[funcs[i]] = 0;
    check_err_status(want, "after clearing all");
    case_end();
  endtask

  // the event queue fills while the controller takes nothing
  task automatic case_err_lost();
    bit [31:0] data;
    case_begin("err_lost_w1c");
    allow_event(ERR_UNMAPPED_WR);
    err_ready_pct = 0;
    tb_top.idle(4);
    for (int i = 0; i < 96; i++) tb_top.drv.mmio_write(vf_b, 0, 'h400, 32'(i));
    tb_top.drv.sync(vf_b);
    tb_top.idle(200);
    foreach (funcs[i]) begin
      read_word(funcs[i], REG_ERR_LOST, data);
      if (data != (funcs[i] == vf_b ? 32'h1 : 32'h0))
        fail($sformatf("ERR_LOST of function %0d reads %h with function %0d flooding", funcs[i],
                       data, vf_b));
    end
    tb_top.drv.mmio_write(vf_b, 0, REG_ERR_LOST, 32'hFFFF_FF00);
    tb_top.drv.mmio_write(vf_b, 0, REG_ERR_LOST, 32'hFFFF_FFFF, 4'hE);
    tb_top.drv.sync(vf_b);
    read_word(vf_b, REG_ERR_LOST, data);
    if (data != 32'h1) fail($sformatf("ERR_LOST cleared by a write without bit 0: %h", data));
    tb_top.drv.mmio_write(vf_b, 0, REG_ERR_LOST, 32'h1, 4'h1);
    tb_top.drv.sync(vf_b);
    read_word(vf_b, REG_ERR_LOST, data);
    if (data != 32'h0) fail($sformatf("ERR_LOST reads %h after its W1C", data));
    err_ready_pct = 70;
    tb_top.idle(2000);
    allow_code.delete(ERR_UNMAPPED_WR);
    clear_errors(vf_b);
    case_end();
  endtask

  // ==========================================================================
  // Command and fault ring status
  // ==========================================================================

  task automatic wait_bit(int func, int offset, int bit_index, bit value, string what);
    bit [31:0] data;
    longint    start;
    start = cycle;
    forever begin
      read_word(func, offset, data);
      if (data[bit_index] == value) return;
      if (cycle - start > 4 * timeout_cycles + 4000) begin
        fail($sformatf("%s: bit %0d of %h of function %0d never %0b", what, bit_index, offset,
                       func, value));
        return;
      end
      tb_top.idle(100);
    end
  endtask

  task automatic case_ring_status();
    bit [31:0] data;
    bit [31:0] want[int];
    case_begin("ring_status_w1c");

    // an unknown opcode stops each ring
    foreach (funcs[i]) begin
      tb_top.drv.cmd_ring_setup(funcs[i], 16);
      tb_top.drv.cmd_push(funcs[i], tb_top.drv.make_cmd(ebl_cmd_op_e'(0)));
    end
    foreach (funcs[i]) begin
      wait_bit(funcs[i], REG_CMD_STATUS, 0, 1, "ring error");
      read_word(funcs[i], REG_CMD_STATUS, data);
      if (data[3:1] != 3'd1 || data[31:9] != 0 || data[7:4] != 0)
        fail($sformatf("CMD_STATUS of function %0d reads %h, expected opcode error", funcs[i], data));
      read_word(funcs[i], REG_CMD_HEAD, data);
      if (data != 0) fail($sformatf("CMD_HEAD of function %0d reads %h at the error", funcs[i], data));
    end

    // a valid command replaces the bad one before the error is cleared
    foreach (funcs[i]) begin
      addr_t     slot;
      ebl_cmd_t  cmd;
      slot = tb_top.drv.cmd_base[funcs[i]];
      cmd  = tb_top.drv.make_cmd(CMD_INV_FUNC);
      host.write64(slot, cmd[63:0]);
      host.write64(slot + 8, cmd[127:64]);
      tb_top.drv.mmio_write(funcs[i], 0, REG_CMD_STATUS, 32'h0);
      tb_top.drv.mmio_write(funcs[i], 0, REG_CMD_STATUS, 32'hFFFF_FFFF, 4'hE);
    end
    foreach (funcs[i]) begin
      tb_top.drv.sync(funcs[i]);
      read_word(funcs[i], REG_CMD_STATUS, data);
      if (!data[0])
        fail($sformatf("CMD_STATUS of function %0d cleared by a write without bit 0", funcs[i]));
    end
    tb_top.drv.mmio_write(vf_a, 0, REG_CMD_STATUS, 32'h1, 4'h1);
    tb_top.drv.sync(vf_a);
    foreach (funcs[i]) begin
      read_word(funcs[i], REG_CMD_STATUS, data);
      if (data[0] != (funcs[i] != vf_a))
        fail($sformatf("CMD_STATUS of function %0d reads %h after function %0d cleared its own",
                       funcs[i], data, vf_a));
    end
    wait_bit(vf_a, REG_CMD_HEAD, 0, 1, "ring resumed");
    foreach (funcs[i]) if (funcs[i] != vf_a) tb_top.drv.mmio_write(funcs[i], 0, REG_CMD_STATUS, 32'h1);
    foreach (funcs[i]) wait_bit(funcs[i], REG_CMD_HEAD, 0, 1, "ring resumed");

    // disabling returns the head to 0
    foreach (funcs[i]) begin
      tb_top.drv.reg_write(funcs[i], REG_CMD_CTRL, 0);
      read_word(funcs[i], REG_CMD_HEAD, data);
      if (data != 0) fail($sformatf("CMD_HEAD of function %0d reads %h with the ring off", funcs[i], data));
    end

    // a fault with the fault ring off sets the overflow bit of its own function
    foreach (funcs[i]) begin
      ebl_axi_req req;
      if (funcs[i] == vf_b) continue;
      req = tb_top.dma.read(40 + i, 64'h5000, 0, funcs[i], 7);
      while (!req.done) @(posedge tb_top.clk);
    end
    foreach (funcs[i]) begin
      read_word(funcs[i], REG_FLT_STATUS, data);
      want[funcs[i]] = funcs[i] == vf_b ? 0 : 1;
      if (data != want[funcs[i]])
        fail($sformatf("FLT_STATUS of function %0d reads %h after a dropped record", funcs[i], data));
      tb_top.drv.mmio_write(funcs[i], 0, REG_FLT_STATUS, 32'hFFFF_FFFE);
      tb_top.drv.mmio_write(funcs[i], 0, REG_FLT_STATUS, 32'hFFFF_FFFF, 4'h8);
    end
    tb_top.drv.mmio_write(0, 0, REG_FLT_STATUS, 32'h1, 4'h1);
    want[0] = 0;
    foreach (funcs[i]) begin
      tb_top.drv.sync(funcs[i]);
      read_word(funcs[i], REG_FLT_STATUS, data);
      if (data != want[funcs[i]])
        fail($sformatf("FLT_STATUS of function %0d reads %h, expected %h", funcs[i], data,
                       want[funcs[i]]));
    end
    foreach (funcs[i]) tb_top.drv.reg_write(funcs[i], REG_FLT_STATUS, 32'h1);
    foreach (funcs[i]) tb_top.drv.sync(funcs[i]);
    case_end();
  endtask

  // ==========================================================================
  // Function-level reset with another function running
  // ==========================================================================

  // reads anywhere in the first half, writes to distinct 512-byte slots above
  function automatic void background(int func, int count);
    int ids;
    ids = func == 0 ? 0 : func == vf_a ? 64 : 128;
    for (int i = 0; i < count; i++) begin
      int    len;
      addr_t offset;
      len    = $urandom_range(3, 0);
      offset = addr_t'($urandom_range(7, 0)) * 4096 + addr_t'($urandom_range(3, 0)) * 512;
      if (i % 2 == 0)
        void'(tb_top.dma.read(ids + i % 32, base[func] + offset, len, func, PASID));
      else
        void'(tb_top.dma.write(ids + 32 + i % 32, base[func] + 64'h8000 + addr_t'(i / 2 % 64) * 512,
                               len, func, PASID, -1, i));
    end
  endfunction

  task automatic prepare_identity(int func);
    tb_top.drv.pasid_table[func] = 0;
    tb_top.drv.roots.delete(tb_top.drv.root_key(func, PASID));
    tb_top.drv.setup_identity(func, PASID, base[func], WINDOW);
  endtask

  task automatic case_flr(int func);
    reg_t      fregs[$];
    reg_t      mregs[$];
    reg_t      gregs[$];
    int        other;
    longint    took;
    longint    bound;
    bit [31:0] data;
    int        status;
    longint    done_before;
    int        unexpected;
    int        open_other;

    case_begin($sformatf("flr_f%0d", func));
    allow_event(ERR_CPL_UNEXPECT);
    other = func == vf_b ? vf_a : vf_b;
    if (other == func) other = 0;
    if (other == func) begin
      fail("a function-level reset test needs a second function running");
      case_end();
      return;
    end
    function_regs(fregs);
    msix_regs(mregs);
    global_regs(gregs);

    // state to lose, and a global that must stay
    prepare_identity(other);
    prepare_identity(func);
    tb_top.drv.reg_write(func, REG_FLT_CTRL, 32'h0000_0502);
    tb_top.drv.reg_write(func, int'(REG_MSIX_TABLE) + 16 * 3 + 12, 32'h0);
    unmapped_write(func, 'h400, 32'h0);
    tb_top.drv.reg_write(0, int'(REG_DRR_WEIGHT) + 4 * func, 32'h0000_0300);
    shadow[0][int'(REG_DRR_WEIGHT) + 4 * func] = 32'h0000_0300;
    tb_top.drv.sync(func);
    tb_top.idle(200);

    // traffic of both functions, then the reset in the middle of it
    background(other, 120);
    background(func, 20);
    tb_top.idle(150);

    // an address already offered stays offered, so wait for it to be taken
    tb_top.dma.hold_func[func] = 1;
    for (int c = 0; c < 2000; c++) begin
      if ((tb_top.dma.ar_cur == null || tb_top.dma.ar_cur.func != func) &&
          (tb_top.dma.aw_cur == null || tb_top.dma.aw_cur.func != func))
        break;
      @(posedge tb_top.clk);
    end
    allow_errors(func);
    done_before = tb_top.dma.last_done_func[other];
    open_other  = 0;
    foreach (live[i]) if (live[i].func == other) open_other++;
    if (open_other == 0) fail($sformatf("function %0d had no DMA open when the FLR started", other));
    unexpected  = count_events(func, ERR_CPL_UNEXPECT);
    bound = timeout_cycles + 1000;
    tb_top.ctl.flr(func, took, bound);
    note($sformatf("FLR of function %0d took %0d cycles", func, took));
    allow_errors(func);

    // the function answers from the next cycle, with its registers at reset
    reset_registers(func);
    tb_top.drv.pasid_table[func] = 0;
    tb_top.drv.roots.delete(tb_top.drv.root_key(func, PASID));
    tb_top.drv.mmio_read(func, 0, REG_FUNC_ID, data, status);
    if (status != CPL_SC) fail($sformatf("first read after FLR of function %0d: status %0d", func, status));
    load_resets(fregs, func);
    load_resets(mregs, func);
    tb_top.idle(200);
    foreach (fregs[k]) begin
      // late completions of the retired reads are logged after the reset
      if (fregs[k].name.substr(0, 3) == "ERR_" && count_events(func, ERR_CPL_UNEXPECT) > unexpected)
        continue;
      if (fregs[k].check_reset) check_reg(func, fregs[k], fregs[k].reset, "after FLR");
    end
    foreach (mregs[k]) if (mregs[k].check_reset) check_reg(func, mregs[k], mregs[k].reset, "after FLR");
    check_all(gregs, 0, "PF globals after FLR");
    check_reg(other, fregs[1], tb_top.drv.pasid_table[other][31:0] & 32'hFFFF_F000,
              "other function after FLR");

    // the other function keeps going, the held requests fault on the empty table
    tb_top.dma.hold_func[func] = 0;
    tb_top.dma.wait_idle(4 * timeout_cycles);
    if (tb_top.dma.last_done_func[other] <= done_before)
      fail($sformatf("function %0d finished nothing across the FLR of function %0d", other, func));
    tb_top.idle(1000);
    clear_errors(func);
    tb_top.drv.reg_write(func, REG_FLT_STATUS, 32'h1);
    tb_top.drv.sync(func);
    foreach (gregs[k]) if (k > 0) write_check(0, gregs[k], gregs[k].reset, 4'hF, "restore");
    case_end();
  endtask
