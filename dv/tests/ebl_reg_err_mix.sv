// ============================================================================
// ebl_reg_err_mix.sv : register traffic mixed with logged host errors
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int        ROUNDS      = 5;
  localparam int        OPS         = 400;
  localparam int        TAG_WINDOW  = 192;
  localparam int        STALL       = 1000;
  localparam int        WIN_BASE    = 'h2000;
  localparam int        WIN_DWS     = 16;
  localparam bit [31:0] ALL_ONES    = 32'hFFFF_FFFF;

  `include "ebl_case_common.svh"
  `include "ebl_reg_table.svh"

  // ==========================================================================
  // Register table
  // ==========================================================================

  // Rings stay disabled, so their registers take any value and none moves
  // by itself.
  function automatic void regs_of(int func, ref reg_t list[$]);
    list.delete();
    list.push_back(make_reg("FUNC_ID", REG_FUNC_ID, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("PASID_BASE_LO", REG_PASID_BASE_LO, ACC_RW, 32'hFFFF_F000, 0));
    list.push_back(make_reg("PASID_BASE_HI", REG_PASID_BASE_HI, ACC_RW, ALL_ONES, 0));
    list.push_back(make_reg("PASID_SIZE", REG_PASID_SIZE, ACC_RW, 32'h0000_001F, 0));
    list.push_back(make_reg("CMD_BASE_LO", REG_CMD_BASE_LO, ACC_RW, 32'hFFFF_FFC0, 0));
    list.push_back(make_reg("CMD_BASE_HI", REG_CMD_BASE_HI, ACC_RW, ALL_ONES, 0));
    list.push_back(make_reg("CMD_SIZE", REG_CMD_SIZE, ACC_RW, 32'h0000_000F, 2, 2, 12, 1));
    list.push_back(make_reg("CMD_HEAD", REG_CMD_HEAD, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("FLT_BASE_LO", REG_FLT_BASE_LO, ACC_RW, 32'hFFFF_FFC0, 0));
    list.push_back(make_reg("FLT_BASE_HI", REG_FLT_BASE_HI, ACC_RW, ALL_ONES, 0));
    list.push_back(make_reg("FLT_SIZE", REG_FLT_SIZE, ACC_RW, 32'h0000_000F, 2, 2, 12, 1));
    list.push_back(make_reg("FLT_HEAD", REG_FLT_HEAD, ACC_RW, 32'h0000_0FFF, 0));
    list.push_back(make_reg("FLT_TAIL", REG_FLT_TAIL, ACC_RO, 32'h0, 0));
    push_msix_regs(list);
    if (func == 0) begin
      foreach (funcs[i]) begin
        int f;
        f = funcs[i];
        list.push_back(make_reg($sformatf("DRR_WEIGHT%0d", f), int'(REG_DRR_WEIGHT) + 4 * f,
                                ACC_RW, 32'h0000_FFFF, 512, 64, 'hFFFF, 1));
        list.push_back(make_reg($sformatf("DESC_QUOTA%0d", f), int'(REG_DESC_QUOTA) + 4 * f,
                                ACC_RW, 32'h0000_01FF, 64, 1, 256, 1));
      end
    end
  endfunction

  // Aligned 8-byte words whose two registers are both mapped. FLT_SIZE and
  // FLT_HEAD are not written together, because the mask of FLT_HEAD follows
  // FLT_SIZE.
  function automatic void pairs_of(int func, bit for_write, ref int list[$]);
    list = '{int'(REG_PASID_BASE_LO), int'(REG_CMD_BASE_LO), int'(REG_CMD_SIZE),
             int'(REG_FLT_BASE_LO), int'(REG_MSIX_PBA)};
    if (!for_write) list.push_back(int'(REG_FLT_SIZE));
    for (int v = 0; v < VECTORS; v++) begin
      list.push_back(int'(REG_MSIX_TABLE) + 16 * v);
      list.push_back(int'(REG_MSIX_TABLE) + 16 * v + 8);
    end
  endfunction

  // offsets of BAR0 that no register of the function names
  function automatic void holes_of(int func, ref int list[$]);
    if (func == 0) list = '{'h004, 'h01C, 'h030, 'h044, 'h10C, 'h21C, 'h31C, 'h400, 'h80C,
                            'hE00, 'hFFC, 'h1100, 'h17FC, 'h1808, 'h1FFC};
    else list = '{'h004, 'h044, 'h10C, 'h800, 'h808, 'h900, 'hD00, 'h1100, 'h1808, 'h1FFC};
  endfunction

  // ==========================================================================
  // State of the run
  // ==========================================================================

  // a host read in flight, one or two DWs, and the values each may return
  typedef struct {
    ebl_tlp    request;
    int        func;
    int        status;
    int        words;
    int        offset;
    bit [31:0] want[2];
    bit [31:0] later0[$];
    bit [31:0] later1[$];
    longint    serial;
    string     what;
  } pending_t;

  int        funcs[$];
  reg_t      regs[int][$];
  bit [31:0] shadow[int][int];
  bit        win_known[int][int];
  pending_t  pending[$];
  longint    issued;
  bit [31:0] status_want[int];
  int        events_wanted[int];
  bit [31:0] bell_value[int][int];
  longint    kinds[string];
  bit        trace;

  // ==========================================================================
  // Register model
  // ==========================================================================

  // The clamp applies to the field after the byte enables, and FLT_HEAD is
  // masked with the ring size in force when it is written.
  function automatic bit [31:0] after_write(int func, reg_t r, bit [31:0] data, bit [3:0] be);
    bit [31:0] value;
    if (r.access == ACC_RO) return shadow[func][r.offset];
    if (r.offset == REG_FLT_HEAD) r.mask = (32'h1 << shadow[func][REG_FLT_SIZE]) - 1;
    value = ((shadow[func][r.offset] & ~byte_mask(be)) | (data & byte_mask(be))) & r.mask;
    if (r.clamped) begin
      if (int'(value) < r.low) value = r.low;
      if (int'(value) > r.high) value = r.high;
    end
    return value;
  endfunction

  function automatic int reg_index(int func, int offset);
    foreach (regs[func][k]) if (regs[func][k].offset == offset) return k;
    return -1;
  endfunction

  function automatic void load_resets(int func);
    foreach (regs[func][k]) shadow[func][regs[func][k].offset] = regs[func][k].reset;
    shadow[func][REG_FUNC_ID] = {16'(VERSION), 2'b00, 6'(tb_top.NF - 1), 2'b00, 6'(func)};
  endfunction

  // Posted writes may pass a read, so the values of later writes of the
  // same offset are accepted beside the one the read was issued behind.
  function automatic void set_shadow(int func, int offset, bit [31:0] value);
    shadow[func][offset] = value;
    foreach (pending[i]) begin
      if (pending[i].func != func) continue;
      if (pending[i].offset == offset) pending[i].later0.push_back(value);
      if (pending[i].words == 2 && pending[i].offset + 4 == offset)
        pending[i].later1.push_back(value);
    end
  endfunction

  // window words start from what the GPU model holds before any write
  function automatic bit [31:0] window_word(int func, int offset);
    bit [63:0] word;
    if (!win_known[func].exists(offset)) begin
      word = tb_top.gpu.read_reg(func, MM_ADDR_W'(offset));
      shadow[func][offset] = offset % 8 ? word[63:32] : word[31:0];
      win_known[func][offset] = 1;
    end
    return shadow[func][offset];
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================

  function automatic int pick_func();
    return funcs[$urandom_range(funcs.size() - 1, 0)];
  endfunction

  function automatic void tally(string kind);
    if (!kinds.exists(kind)) kinds[kind] = 0;
    kinds[kind]++;
  endfunction

  // Host tags wrap at 256, so a new request waits for a read issued that
  // many requests before it.
  task automatic count_request();
    while (pending.size() != 0 && issued - pending[0].serial >= TAG_WINDOW)
      @(posedge tb_top.clk);
    issued++;
  endtask

  function automatic ebl_tlp write_tlp(int func, int bar, int offset, int words);
    ebl_tlp tlp;
    tlp = tb_top.drv.host_request(1'b1, func, bar, offset, 4 * words);
    for (int i = 0; i < words; i++) tlp.payload.push_back($urandom());
    return tlp;
  endfunction

  // the event of a host request, against function 0 above NUM_VFS
  function automatic void want_event(int func, int code);
    int target;
    target = func < tb_top.NF ? func : 0;
    expect_event(target, code);
    status_want[target] |= 32'h1 << code;
    events_wanted[target]++;
  endfunction

  task automatic send(ebl_tlp tlp, string what);
    if (trace) note($sformatf("f%0d %s: %s", tlp.func, what, tlp.sprint()));
    tally(what.substr(0, 5) == "write " ? "register write" :
          what.substr(0, 4) == "read " ? "register read" : what);
    tb_top.drv.send(tlp);
  endtask

  task automatic post(ebl_tlp tlp, string what, int code = ERR_NONE);
    count_request();
    if (code != ERR_NONE) want_event(tlp.func, code);
    send(tlp, what);
  endtask

  task automatic read(int func, int bar, int offset, int bytes, int status, string what,
                      int code = ERR_NONE, ebl_tlp tlp = null);
    pending_t item;
    count_request();
    if (tlp == null) tlp = tb_top.drv.host_request(1'b0, func, bar, offset, bytes);
    item.request = tlp;
    item.func    = func;
    item.status  = status;
    item.words   = bytes == 8 ? 2 : 1;
    item.offset  = offset;
    item.serial  = issued;
    item.what    = what;
    if (status == CPL_SC) begin
      for (int d = 0; d < item.words; d++) begin
        if (bar == 2) item.want[d] = 32'h0;
        else if (offset >= WIN_BASE) item.want[d] = window_word(func, offset + 4 * d);
        else item.want[d] = shadow[func][offset + 4 * d];
      end
    end
    if (code != ERR_NONE) want_event(func, code);
    tb_top.drv.reads_open++;
    pending.push_back(item);
    send(tlp, what);
  endtask

  // ==========================================================================
  // Completions
  // ==========================================================================

  task automatic collector();
    forever begin
      ebl_tlp   request;
      ebl_tlp   reply;
      pending_t item;
      while (pending.size() == 0) @(posedge tb_top.clk);
      request = pending[0].request;
      tb_top.drv.wait_reply(request, reply);
      item = pending.pop_front();
      tb_top.drv.reads_open--;
      if (reply == null) continue;
      tb_top.drv.check_reply_header(item.request, reply, item.func);
      if (reply.status != item.status) begin
        fail($sformatf("%s of function %0d at %h answered status %0d, expected %0d", item.what,
                       item.func, item.offset, reply.status, item.status));
        continue;
      end
      if (item.status != CPL_SC) continue;
      if (reply.payload.size() != item.words) begin
        fail($sformatf("%s of function %0d at %h returned %0d DW, expected %0d", item.what,
                       item.func, item.offset, reply.payload.size(), item.words));
        continue;
      end
      if (reply.payload[0] !== item.want[0] && !(reply.payload[0] inside {item.later0}))
        fail($sformatf("%s of function %0d at %h reads %h, expected %h%s", item.what, item.func,
                       item.offset, reply.payload[0], item.want[0],
                       item.later0.size() == 0 ? "" : " or a later write"));
      if (item.words == 2 && reply.payload[1] !== item.want[1] &&
          !(reply.payload[1] inside {item.later1}))
        fail($sformatf("%s of function %0d at %h reads %h, expected %h%s", item.what, item.func,
                       item.offset + 4, reply.payload[1], item.want[1],
                       item.later1.size() == 0 ? "" : " or a later write"));
    end
  endtask

  task automatic drain_reads();
    while (pending.size() != 0 || host_requests.size() != 0) @(posedge tb_top.clk);
  endtask

  // ==========================================================================
  // Ordinary traffic
  // ==========================================================================

  task automatic reg_write(int func);
    reg_t      r;
    bit [3:0]  be;
    bit [31:0] data;
    ebl_tlp    tlp;
    r    = regs[func][$urandom_range(regs[func].size() - 1, 0)];
    be   = $urandom_range(99, 0) < 20 ? 4'($urandom_range(14, 1)) : 4'hF;
    data = $urandom();
    tlp  = write_tlp(func, 0, r.offset, 1);
    tlp.first_be   = be;
    tlp.payload[0] = data;
    set_shadow(func, r.offset, after_write(func, r, data, be));
    post(tlp, $sformatf("write %s", r.name));
  endtask

  task automatic reg_write_pair(int func);
    int     list[$];
    int     offset;
    ebl_tlp tlp;
    pairs_of(func, 1, list);
    offset = list[$urandom_range(list.size() - 1, 0)];
    tlp    = write_tlp(func, 0, offset, 2);
    for (int d = 0; d < 2; d++) begin
      int k;
      k = reg_index(func, offset + 4 * d);
      set_shadow(func, offset + 4 * d, after_write(func, regs[func][k], tlp.payload[d], 4'hF));
    end
    post(tlp, "two-DW register write");
  endtask

  task automatic reg_read(int func);
    reg_t r;
    r = regs[func][$urandom_range(regs[func].size() - 1, 0)];
    read(func, 0, r.offset, 4, CPL_SC, $sformatf("read %s", r.name));
  endtask

  task automatic reg_read_pair(int func);
    int list[$];
    pairs_of(func, 0, list);
    read(func, 0, list[$urandom_range(list.size() - 1, 0)], 8, CPL_SC, "two-DW register read");
  endtask

  task automatic doorbell_write(int func);
    int     bell;
    ebl_tlp tlp;
    if ($urandom_range(3, 0) == 0) begin
      bell = 2 * $urandom_range(DOORBELLS / 2 - 1, 0);
      tlp  = write_tlp(func, 2, 4 * bell, 2);
      bell_value[func][bell]     = tlp.payload[0];
      bell_value[func][bell + 1] = tlp.payload[1];
      post(tlp, "two-doorbell write");
    end else begin
      bell = $urandom_range(DOORBELLS - 1, 0);
      tlp  = write_tlp(func, 2, 4 * bell, 1);
      bell_value[func][bell] = tlp.payload[0];
      post(tlp, "doorbell write");
    end
  endtask

  task automatic doorbell_read(int func);
    read(func, 2, 4 * $urandom_range(DOORBELLS - 1, 0), 4, CPL_SC, "doorbell read");
  endtask

  task automatic window_write(int func);
    int     offset;
    ebl_tlp tlp;
    if ($urandom_range(3, 0) == 0) begin
      offset = WIN_BASE + 8 * $urandom_range(WIN_DWS / 2 - 1, 0);
      tlp    = write_tlp(func, 0, offset, 2);
      for (int d = 0; d < 2; d++) begin
        void'(window_word(func, offset + 4 * d));
        set_shadow(func, offset + 4 * d, tlp.payload[d]);
      end
      post(tlp, "two-DW window write");
    end else begin
      bit [3:0] be;
      offset = WIN_BASE + 4 * $urandom_range(WIN_DWS - 1, 0);
      be     = $urandom_range(99, 0) < 25 ? 4'($urandom_range(14, 1)) : 4'hF;
      tlp    = write_tlp(func, 0, offset, 1);
      tlp.first_be = be;
      set_shadow(func, offset, (window_word(func, offset) & ~byte_mask(be)) |
                               (tlp.payload[0] & byte_mask(be)));
      post(tlp, "window write");
    end
  endtask

  // A window read that finds the own queue of its function full is answered
  // CA at once. At most two window reads of a function are kept in flight,
  // so that queue never fills, and a register read goes in place of a third.
  function automatic int window_reads(int func);
    int count;
    count = 0;
    foreach (pending[i])
      if (pending[i].func == func && pending[i].request.bar == 0 && pending[i].offset >= WIN_BASE)
        count++;
    return count;
  endfunction

  task automatic window_read(int func);
    if (window_reads(func) >= 2)
      reg_read(func);
    else if ($urandom_range(2, 0) == 0)
      read(func, 0, WIN_BASE + 8 * $urandom_range(WIN_DWS / 2 - 1, 0), 8, CPL_SC,
           "two-DW window read");
    else
      read(func, 0, WIN_BASE + 4 * $urandom_range(WIN_DWS - 1, 0), 4, CPL_SC, "window read");
  endtask

  // ==========================================================================
  // Requests that log an error
  // ==========================================================================

  function automatic ebl_tlp message(int func, logic [4:0] kind, bit [7:0] code, int words);
    ebl_tlp tlp;
    tlp = host_message(func, kind, code, words);
    for (int i = 0; i < words; i++) tlp.payload.push_back($urandom());
    return tlp;
  endfunction

  // a word of a block register, the MSI-X table or, for accesses of at most
  // two DWs, the pending bits
  function automatic int register_word(bit with_pba = 1);
    case ($urandom_range(with_pba ? 3 : 2, 0))
      0:       return int'(REG_PASID_BASE_LO);
      1:       return int'(REG_CMD_BASE_LO);
      2:       return int'(REG_MSIX_TABLE) + 16 * $urandom_range(VECTORS - 1, 0);
      default: return int'(REG_MSIX_PBA);
    endcase
  endfunction

  task automatic error_write(int func);
    ebl_tlp tlp;
    int     list[$];
    int     offset;
    case ($urandom_range(10, 0))
      0: begin
        tlp = write_tlp(func, 0, register_word(0), 3);
        post(tlp, "three-DW register write", ERR_CA_SENT);
      end
      1: begin
        tlp = write_tlp(func, 0, register_word() + 4, 2);
        post(tlp, "register write across a word", ERR_CA_SENT);
      end
      2: begin
        holes_of(func, list);
        tlp = write_tlp(func, 0, list[$urandom_range(list.size() - 1, 0)], 1);
        post(tlp, "write to a register hole", ERR_UNMAPPED_WR);
      end
      3: begin
        if ($urandom_range(1, 0)) tlp = write_tlp(func, 2, 4 * $urandom_range(1023, DOORBELLS), 1);
        else tlp = write_tlp(func, 1 + 2 * $urandom_range(1, 0), 4 * $urandom_range(63, 0), 1);
        post(tlp, "write to an unmapped BAR offset", ERR_UNMAPPED_WR);
      end
      4: begin
        case ($urandom_range(2, 0))
          0:       tlp = message(func, TYPE_MSG_LOCAL, MSG_VENDOR0, $urandom_range(2, 1));
          1:       tlp = message(func, TYPE_MSG_BROADCAST, MSG_PME_TURN_OFF, 0);
          default: tlp = message(func, TYPE_MSG_LOCAL, MSG_PME_TURN_OFF, 0);
        endcase
        post(tlp, "unsupported message", ERR_UR_REQUEST);
      end
      5: begin
        case ($urandom_range(3, 0))
          0: tlp = write_tlp(func, 0, register_word(), 1);
          1: tlp = write_tlp(func, 0, register_word(), 2);
          2: tlp = write_tlp(func, 0, WIN_BASE + 4 * $urandom_range(WIN_DWS - 1, 0), 1);
          default: tlp = write_tlp(func, 2, 4 * $urandom_range(DOORBELLS - 1, 0), 1);
        endcase
        tlp.ep = 1'b1;
        post(tlp, "poisoned write", ERR_POISONED_REQ);
      end
      6: begin
        tlp = write_tlp(func, 2, 4 * $urandom_range(DOORBELLS - 1, 0), 1);
        tlp.first_be = 4'($urandom_range(14, 1));
        post(tlp, "partial doorbell write", ERR_UNMAPPED_WR);
      end
      7: begin
        if ($urandom_range(1, 0)) tlp = write_tlp(func, 2, 8 * $urandom_range(6, 0), 3);
        else tlp = write_tlp(func, 2, 8 * $urandom_range(6, 0) + 4, 2);
        post(tlp, "over-size doorbell write", ERR_CA_SENT);
      end
      8: begin
        if ($urandom_range(1, 0)) tlp = write_tlp(func, 0, WIN_BASE + 8 * $urandom_range(6, 0), 3);
        else tlp = write_tlp(func, 0, WIN_BASE + 8 * $urandom_range(6, 0) + 4, 2);
        post(tlp, "over-size window write", ERR_CA_SENT);
      end
      9: begin
        // the mapped DW is written
        tlp = write_tlp(func, 0, REG_PASID_SIZE, 2);
        set_shadow(func, REG_PASID_SIZE, after_write(func, regs[func][reg_index(func,
                   REG_PASID_SIZE)], tlp.payload[0], 4'hF));
        post(tlp, "two-DW write with its second DW unmapped", ERR_UNMAPPED_WR);
      end
      default: begin
        if (tb_top.NF < MAX_FUNCS) begin
          tlp = write_tlp($urandom_range(MAX_FUNCS - 1, tb_top.NF), 0, register_word(), 1);
          post(tlp, "write to a function above NUM_VFS", ERR_UNMAPPED_WR);
        end else begin
          post(message(func, TYPE_MSG_LOCAL, MSG_VENDOR1, 1), "vendor type 1 message");
        end
      end
    endcase
  endtask

  task automatic error_read(int func);
    int list[$];
    case ($urandom_range(5, 0))
      0: begin
        holes_of(func, list);
        read(func, 0, list[$urandom_range(list.size() - 1, 0)], 4, CPL_UR,
             "read of a register hole", ERR_UR_REQUEST);
      end
      1: read(func, 2, 4 * $urandom_range(1023, DOORBELLS), 4, CPL_UR,
              "read past the doorbells", ERR_UR_REQUEST);
      2: read(func, 0, register_word(0), 12, CPL_CA, "three-DW register read", ERR_CA_SENT);
      3: read(func, 0, register_word() + 4, 8, CPL_CA, "register read across a word",
              ERR_CA_SENT);
      4: begin
        if (window_reads(func) >= 2)
          read(func, 0, register_word() + 4, 8, CPL_CA, "register read across a word",
               ERR_CA_SENT);
        else
          read(func, 0, WIN_BASE + 8 * $urandom_range(6, 0) + 4, 8, CPL_CA,
               "window read across a word", ERR_CA_SENT);
      end
      default: begin
        if (tb_top.NF < MAX_FUNCS)
          read($urandom_range(MAX_FUNCS - 1, tb_top.NF), 0, REG_PASID_BASE_LO, 4, CPL_UR,
               "read of a function above NUM_VFS", ERR_UR_REQUEST);
        else
          read(func, 0, 'h1100, 4, CPL_UR, "read of a table hole", ERR_UR_REQUEST);
      end
    endcase
  endtask

  // ==========================================================================
  // Rounds
  // ==========================================================================

  // Weights of the request kinds, drawn once a run.
  int weights[10];

  task automatic one_op();
    int f;
    int total;
    int pick;
    f     = pick_func();
    total = 0;
    foreach (weights[k]) total += weights[k];
    pick = $urandom_range(total - 1, 0);
    foreach (weights[k]) begin
      if (pick >= weights[k]) begin
        pick -= weights[k];
        continue;
      end
      case (k)
        0:       reg_write(f);
        1:       reg_write_pair(f);
        2:       reg_read(f);
        3:       reg_read_pair(f);
        4:       doorbell_write(f);
        5:       doorbell_read(f);
        6:       window_write(f);
        7:       window_read(f);
        8:       error_write(f);
        default: error_read(f);
      endcase
      break;
    end
  endtask

  function automatic int draw_gap();
    int roll;
    roll = $urandom_range(99, 0);
    if (roll < 55) return $urandom_range(4, 0);
    if (roll < 90) return $urandom_range(12, 5);
    return $urandom_range(40, 13);
  endfunction

  // Once every request has been answered and every event has had its time
  // to reach the port, a missing event must show in ERR_LOST of its
  // function, and ERR_STATUS holds the bit of every event logged.
  task automatic check_round(string what);
    drain_reads();
    err_ready_pct = 100;
    tb_top.idle(int'(timeout_cycles + drain_bound) + 600);
    foreach (funcs[i]) begin
      int        f;
      int        suspects;
      int        status;
      bit [31:0] data;
      f = funcs[i];
      tb_top.drv.mmio_read(f, 0, REG_ERR_STATUS, data, status);
      if (status == CPL_SC && data != status_want[f])
        fail($sformatf("%s: ERR_STATUS of function %0d reads %h, expected %h", what, f, data,
                       status_want[f]));
      tb_top.drv.mmio_read(f, 0, REG_ERR_FIRST, data, status);
      if (status == CPL_SC) begin
        if (status_want[f] == 0 && data != 0)
          fail($sformatf("%s: ERR_FIRST of function %0d reads %h without an error", what, f,
                         data));
        if (status_want[f] != 0 && (!data[31] || !status_want[f][data[4:0]]))
          fail($sformatf("%s: ERR_FIRST of function %0d reads %h, codes logged %h", what, f,
                         data, status_want[f]));
      end
      tb_top.drv.mmio_read(f, 0, REG_ERR_LOST, data, status);
      suspects = 0;
      foreach (lost_suspects[s]) if (lost_suspects[s].func == f) suspects++;
      if (status == CPL_SC) begin
        if (data[0] && suspects == 0)
          fail($sformatf("%s: ERR_LOST of function %0d set, and all its %0d events were sent",
                         what, f, events_wanted[f]));
        if (suspects != 0 || data[0])
          note($sformatf("%s: function %0d lost %0d of %0d events, ERR_LOST %0d", what, f,
                         suspects, events_wanted[f], data[0]));
        if (!data[0])
          foreach (lost_suspects[s])
            if (lost_suspects[s].func == f)
              note($sformatf("%s: code %0d of function %0d, request queued at cycle %0d", what,
                             lost_suspects[s].code, f, lost_suspects[s].cycle));
      end
      settle_lost(f, status == CPL_SC && data[0]);
    end

    // cleared, and read back so that the next round starts from zero
    foreach (funcs[i]) begin
      tb_top.drv.mmio_write(funcs[i], 0, REG_ERR_STATUS, ALL_ONES);
      tb_top.drv.mmio_write(funcs[i], 0, REG_ERR_LOST, ALL_ONES);
    end
    foreach (funcs[i]) begin
      int        status;
      bit [31:0] data;
      tb_top.drv.mmio_read(funcs[i], 0, REG_ERR_STATUS, data, status);
      if (status == CPL_SC && data != 0)
        fail($sformatf("%s: ERR_STATUS of function %0d reads %h after its clear", what,
                       funcs[i], data));
      tb_top.drv.mmio_read(funcs[i], 0, REG_ERR_LOST, data, status);
      if (status == CPL_SC && data != 0)
        fail($sformatf("%s: ERR_LOST of function %0d reads %h after its clear", what, funcs[i],
                       data));
      status_want[funcs[i]]   = 0;
      events_wanted[funcs[i]] = 0;
    end
  endtask

  // A stalled round takes no event in its first STALL cycles, so the queues
  // fill and ERR_LOST is set. The stall stays well below the time after
  // which the model counts an event as missing.
  task automatic run_round(int round, int ops);
    bit     stalled;
    int     ready;
    longint stall_end;
    stalled   = $urandom_range(4, 0) == 0;
    ready     = 40 + 10 * $urandom_range(6, 0);
    stall_end = stalled ? cycle + STALL : cycle;
    err_ready_pct = stalled ? 0 : ready;
    rx_gap_pct    = $urandom_range(2, 0) * 5;
    rx_idle_pct   = $urandom_range(1, 0) * 3;
    case_begin($sformatf("round%0d", round));
    note($sformatf("round %0d: %0d requests, err_ready %0d%%%s, rx gaps %0d%%", round, ops,
                   ready, stalled ? " after a stall" : "", rx_gap_pct));
    for (int n = 0; n < ops; n++) begin
      one_op();
      tb_top.idle(draw_gap());
      if (cycle >= stall_end) err_ready_pct = ready;
    end
    check_round($sformatf("round %0d", round));
    case_end();
  endtask

  // every doorbell was forwarded, last with the value of its last full write
  task automatic check_doorbells();
    tb_top.idle(400);
    foreach (bell_value[f, bell]) begin
      bit [31:0] value;
      bit        seen;
      seen = 0;
      foreach (tb_top.gpu.write_log[i]) begin
        if (tb_top.gpu.write_log[i].func != f ||
            tb_top.gpu.write_log[i].addr != MM_DOORBELL_BASE + 4 * bell)
          continue;
        value = bell % 2 ? tb_top.gpu.write_log[i].data[63:32] :
                           tb_top.gpu.write_log[i].data[31:0];
        seen = 1;
      end
      if (!seen) fail($sformatf("doorbell %0d of function %0d never forwarded", bell, f));
      else if (value != bell_value[f][bell])
        fail($sformatf("doorbell %0d of function %0d forwarded last as %h, expected %h", bell, f,
                       value, bell_value[f][bell]));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int rounds;
    int ops;
    int vf_count;
    tb_top.test_name = "test_reg_err_mix";
    trace  = $test$plusargs("trace_ops");
    rounds = ROUNDS;
    ops    = OPS;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("ops=%d", ops));
    tb_top.start(20, 120, CPL_TIMEOUT_MIN);
    lost_reads_on = 1;

    // the PF and several VFs, the last VF among them as often as not
    funcs    = '{0};
    vf_count = tb_top.NF - 1 < 5 ? tb_top.NF - 1 : 3 + $urandom_range(2, 0);
    if (vf_count > 0 && $urandom_range(1, 0)) funcs.push_back(tb_top.NF - 1);
    while (funcs.size() < vf_count + 1) begin
      int f;
      f = $urandom_range(tb_top.NF - 1, 1);
      if (!(f inside {funcs})) funcs.push_back(f);
    end
    foreach (funcs[i]) begin
      reg_t list[$];
      regs_of(funcs[i], list);
      regs[funcs[i]] = list;
      load_resets(funcs[i]);
      status_want[funcs[i]]   = 0;
      events_wanted[funcs[i]] = 0;
    end
    status_want[0]   = 0;
    events_wanted[0] = 0;

    weights = '{14, 5, 20, 6, 6, 3, 6, 5, 25, 10};
    foreach (weights[k]) weights[k] = weights[k] / 2 + $urandom_range(weights[k], 0);
    begin
      string names;
      names = "";
      foreach (funcs[i]) names = {names, $sformatf(" %0d", funcs[i])};
      note($sformatf("functions%s", names));
    end

    fork
      collector();
    join_none
    for (int r = 0; r < rounds; r++) run_round(r, ops);
    check_doorbells();
    foreach (kinds[k]) note($sformatf("%0d x %s", kinds[k], k));
    tb_top.finish_test();
  end

endmodule
