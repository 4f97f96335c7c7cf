// ============================================================================
// ebl_err_reg_race.sv : posted error events beside register reads
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam int        EARLIEST        = -8;
  localparam int        FARTHEST        = 24;
  localparam int        EVENT_WAIT      = 1000;
  localparam bit [31:0] KEEP            = 32'h0004_7000;
  localparam int        UNMAPPED        = 'h400;
  localparam int        UNMAPPED_WRITE  = 'h404;
  localparam int        PBA_CROSS       = 'h1804;
  localparam int        TABLE_CROSS     = 'h100C;
  localparam int        WIN_BASE        = 16'h2000;
  localparam int        WIN_READ        = WIN_BASE + 16'h0800;
  localparam int        WIN_DROPPED     = WIN_BASE + 16'h0100;
  localparam int        WIN_POISONED    = WIN_BASE + 16'h0020;
  localparam bit [31:0] WIN_TIMEOUT_SET = 32'h0000_0400;
  localparam bit [31:0] ALL_ONES        = 32'hFFFF_FFFF;

  `include "ebl_case_common.svh"

  typedef enum int {
    FORM_CA_SENT,
    FORM_UNMAPPED_WR,
    FORM_UR_MESSAGE,
    FORM_POISONED,
    FORM_DOORBELL_BYTES,
    FORM_WIN_GIVEN_UP
  } form_e;

  typedef enum int {
    READ_REGISTER,
    READ_PAIR,
    READ_UNMAPPED,
    READ_OVERSIZE,
    READ_WINDOW
  } read_kind_e;

  int     reader;
  int     writer;
  int     serial;
  int     trials;
  int     lost_counted;
  int     failed_trials;
  string  failed_at[$];

  // receive-port cycle of each header taken, while this test runs
  bit     watching;
  longint taken_at[bit [127:0]];

  always @(posedge tb_top.clk) begin
    if (watching && tb_top.rst_n && tb_top.rx_valid && tb_top.rx_ready)
      for (int s = 0; s < SEGS; s++)
        if (tb_top.rx_sop[s]) taken_at[tb_top.rx_hdr[HDR_W * s +: HDR_W]] = cycle;
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  function automatic string form_name(form_e form);
    case (form)
      FORM_CA_SENT:        return "over-size write";
      FORM_UNMAPPED_WR:    return "write to an unmapped offset";
      FORM_UR_MESSAGE:     return "message of an unsupported type";
      FORM_POISONED:       return "poisoned write";
      FORM_DOORBELL_BYTES: return "doorbell write without all bytes of a DW";
      default:             return "window write behind given-up writes";
    endcase
  endfunction

  function automatic int form_code(form_e form);
    case (form)
      FORM_CA_SENT:        return ERR_CA_SENT;
      FORM_UNMAPPED_WR:    return ERR_UNMAPPED_WR;
      FORM_UR_MESSAGE:     return ERR_UR_REQUEST;
      FORM_POISONED:       return ERR_POISONED_REQ;
      FORM_DOORBELL_BYTES: return ERR_UNMAPPED_WR;
      default:             return ERR_WIN_WR_TIMEOUT;
    endcase
  endfunction

  function automatic string read_name(read_kind_e kind);
    case (kind)
      READ_REGISTER: return "PASID_BASE_LO read";
      READ_PAIR:     return "two-DW PASID_BASE read";
      READ_UNMAPPED: return "unmapped register read";
      READ_OVERSIZE: return "three-DW register read";
      default:       return "window read";
    endcase
  endfunction

  // targets of each form, swept one after another
  function automatic int variants(form_e form);
    case (form)
      FORM_CA_SENT:        return 3;
      FORM_UNMAPPED_WR:    return 7;
      FORM_UR_MESSAGE:     return 2;
      FORM_POISONED:       return 4;
      default:             return 2;
    endcase
  endfunction

  function automatic string variant_name(form_e form, int variant);
    case (form)
      FORM_CA_SENT: begin
        case (variant)
          0:       return "two DWs across the PBA word at 0x1804";
          1:       return "two DWs across an MSI-X table word at 0x100C";
          default: return "three DWs at PASID_BASE_LO";
        endcase
      end
      FORM_UNMAPPED_WR: begin
        case (variant)
          0:       return "block register hole at 0x404";
          1:       return "PF global range at 0x808 of a VF";
          2:       return "gap after the MSI-X table at 0x1100";
          3:       return "gap after the PBA at 0x1C00";
          4:       return "BAR2 above the doorbells at 0x40";
          5:       return "BAR1";
          default: return "two DWs at 0x108, the second unmapped";
        endcase
      end
      FORM_UR_MESSAGE:
        return variant == 0 ? "vendor type 0 message with data" : "PME_Turn_Off broadcast";
      FORM_POISONED: begin
        case (variant)
          0:       return "poisoned write of PASID_BASE_HI";
          1:       return "poisoned window write";
          2:       return "poisoned doorbell write";
          default: return "poisoned MSI-X table write";
        endcase
      end
      FORM_DOORBELL_BYTES:
        return variant == 0 ? "doorbell DW with two bytes" : "doorbell pair, second DW with three bytes";
      default:
        return variant == 0 ? "given-up window write of one DW" : "given-up window write of two DWs";
    endcase
  endfunction

  function automatic ebl_tlp message(int f, logic [4:0] kind, bit [7:0] code, int words,
                                      int index);
    ebl_tlp tlp;
    tlp     = host_message(f, kind, code, words);
    tlp.tag = 10'(index % 256);
    for (int i = 0; i < words; i++) tlp.payload.push_back(32'hE000_0000 | index);
    return tlp;
  endfunction

  function automatic ebl_tlp write_of(int f, int bar, int offset, int bytes, int index);
    ebl_tlp tlp;
    tlp = tb_top.drv.host_request(1'b1, f, bar, offset, bytes);
    for (int i = 0; i < tlp.len_dw(); i++) tlp.payload.push_back(32'hE000_0000 | index << 4 | i);
    return tlp;
  endfunction

  function automatic ebl_tlp make_write(int f, form_e form, int variant, int index);
    ebl_tlp tlp;
    case (form)
      FORM_CA_SENT: begin
        case (variant)
          0:       tlp = write_of(f, 0, PBA_CROSS, 8, index);
          1:       tlp = write_of(f, 0, TABLE_CROSS, 8, index);
          default: tlp = write_of(f, 0, REG_PASID_BASE_LO, 12, index);
        endcase
      end
      FORM_UNMAPPED_WR: begin
        case (variant)
          0:       tlp = write_of(f, 0, UNMAPPED_WRITE, 4, index);
          1:       tlp = write_of(f, 0, REG_WIN_TIMEOUT, 4, index);
          2:       tlp = write_of(f, 0, 'h1100, 4, index);
          3:       tlp = write_of(f, 0, 'h1C00, 4, index);
          4:       tlp = write_of(f, 2, 'h40, 4, index);
          5:       tlp = write_of(f, 1, 'h0, 4, index);
          default: tlp = write_of(f, 0, REG_PASID_SIZE, 8, index);
        endcase
      end
      FORM_UR_MESSAGE: begin
        if (variant == 0) tlp = message(f, TYPE_MSG_LOCAL, MSG_VENDOR0, 1, index);
        else              tlp = message(f, TYPE_MSG_BROADCAST, MSG_PME_TURN_OFF, 0, index);
      end
      FORM_POISONED: begin
        case (variant)
          0:       tlp = write_of(f, 0, REG_PASID_BASE_HI, 4, index);
          1:       tlp = write_of(f, 0, WIN_POISONED, 4, index);
          2:       tlp = write_of(f, 2, 4 * 5, 4, index);
          default: tlp = write_of(f, 0, int'(REG_MSIX_TABLE) + 16 + 8, 4, index);
        endcase
        tlp.ep = 1'b1;
      end
      FORM_DOORBELL_BYTES: begin
        if (variant == 0) begin
          tlp = write_of(f, 2, 4 * (index % 16), 4, index);
          tlp.first_be = 4'h3;
        end else begin
          tlp = write_of(f, 2, 8 * (index % 8), 8, index);
          tlp.last_be = 4'h7;
        end
      end
      default: tlp = write_of(f, 0, WIN_DROPPED + 8 * (index % 64), variant == 0 ? 4 : 8, index);
    endcase
    return tlp;
  endfunction

  function automatic ebl_tlp make_read(read_kind_e kind);
    case (kind)
      READ_REGISTER: return tb_top.drv.host_request(1'b0, reader, 0, REG_PASID_BASE_LO, 4);
      READ_PAIR:     return tb_top.drv.host_request(1'b0, reader, 0, REG_PASID_BASE_LO, 8);
      READ_UNMAPPED: return tb_top.drv.host_request(1'b0, reader, 0, UNMAPPED, 4);
      READ_OVERSIZE: return tb_top.drv.host_request(1'b0, reader, 0, REG_PASID_BASE_LO, 12);
      default:       return tb_top.drv.host_request(1'b0, reader, 0, WIN_READ, 4);
    endcase
  endfunction

  // event a read logs against the reader, ERR_NONE for a good read
  function automatic int read_code(read_kind_e kind);
    case (kind)
      READ_UNMAPPED: return ERR_UR_REQUEST;
      READ_OVERSIZE: return ERR_CA_SENT;
      default:       return ERR_NONE;
    endcase
  endfunction

  // ==========================================================================
  // Events and status
  // ==========================================================================

  function automatic int wanted_index(int f, int code, bit [127:0] hdr);
    foreach (wanted_events[i])
      if (wanted_events[i].func == f && wanted_events[i].code == code &&
          wanted_events[i].check_hdr && wanted_events[i].hdr == hdr)
        return i;
    return -1;
  endfunction

  function automatic longint seen_cycle(int f, int code, bit [127:0] hdr);
    for (int i = seen_events.size() - 1; i >= 0; i--)
      if (seen_events[i].func == f && seen_events[i].code == code && seen_events[i].hdr == hdr)
        return seen_events[i].cycle;
    return -1;
  endfunction

  // The event must reach err_*, or find its queue full and set ERR_LOST.
  task automatic settle_event(int f, int code, bit [127:0] hdr, string what, output bit ok,
                              output longint sent);
    longint    begun;
    bit [31:0] lost;
    int        index;
    begun = cycle;
    ok    = 1;
    sent  = -1;
    while (wanted_index(f, code, hdr) >= 0 && cycle - begun < EVENT_WAIT) @(posedge tb_top.clk);
    index = wanted_index(f, code, hdr);
    if (index < 0) begin
      sent = seen_cycle(f, code, hdr);
      return;
    end
    wanted_events.delete(index);
    tb_top.drv.reg_read(f, REG_ERR_LOST, lost);
    if (lost[0]) begin
      lost_counted++;
      note($sformatf("%s: event of code %0d of function %0d counted in ERR_LOST", what, code, f));
      tb_top.drv.reg_write(f, REG_ERR_LOST, ALL_ONES);
      return;
    end
    ok = 0;
    fail($sformatf("%s: event of code %0d of function %0d neither sent on err_* nor counted in ERR_LOST",
                   what, code, f));
  endtask

  task automatic status_is(int f, bit [31:0] want, string what, output bit ok);
    bit [31:0] data;
    tb_top.drv.reg_read(f, REG_ERR_STATUS, data);
    ok = data == want;
    if (!ok)
      fail($sformatf("%s: ERR_STATUS of function %0d reads %h, expected %h", what, f, data, want));
  endtask

  task automatic clear_errors(int f);
    tb_top.drv.reg_write(f, REG_ERR_STATUS, ALL_ONES);
    tb_top.drv.reg_write(f, REG_ERR_LOST, ALL_ONES);
    tb_top.drv.sync(f);
  endtask

  task automatic check_reply(read_kind_e kind, ebl_tlp read, ebl_tlp reply, string what,
                             output bit ok);
    bit [31:0] want[$];
    int        status;
    ok = 0;
    if (reply == null) return;
    tb_top.drv.check_reply_header(read, reply, reader);
    case (kind)
      READ_REGISTER: want = '{KEEP};
      READ_PAIR:     want = '{KEEP, 32'h0};
      READ_WINDOW:   want = '{32'(tb_top.gpu.read_reg(reader, WIN_READ))};
      default:       want.delete();
    endcase
    status = kind == READ_UNMAPPED ? CPL_UR : kind == READ_OVERSIZE ? CPL_CA : CPL_SC;
    if (reply.status != status) begin
      fail($sformatf("%s: read answered status %0d, expected %0d: %s", what, reply.status,
                     status, reply.sprint()));
      return;
    end
    if (status == CPL_SC && reply.payload != want) begin
      fail($sformatf("%s: read returned %s with first DW %h, expected %h", what, reply.sprint(),
                     reply.payload.size() != 0 ? reply.payload[0] : 32'h0, want[0]));
      return;
    end
    ok = 1;
  endtask

  // ==========================================================================
  // One read with one posted error behind it
  // ==========================================================================

  task automatic trial(form_e form, int variant, read_kind_e kind, int distance);
    ebl_tlp    read;
    ebl_tlp    write;
    ebl_tlp    reply;
    bit [31:0] reader_want;
    bit        reply_ok;
    bit        writer_ok;
    bit        reader_ok;
    bit        writer_status_ok;
    bit        reader_status_ok;
    bit        all_ok;
    longint    write_sent;
    longint    read_sent;
    string     what;
    int        code;

    read  = make_read(kind);
    write = make_write(writer, form, variant, serial++);
    code  = form_code(form);
    what  = $sformatf("%s %0d cycles %s a %s", variant_name(form, variant),
                      distance < 0 ? -distance : distance, distance < 0 ? "ahead of" : "behind",
                      read_name(kind));
    expect_event_hdr(writer, code, write.pack());
    if (read_code(kind) != ERR_NONE) expect_event_hdr(reader, read_code(kind), read.pack());

    // the write distance cycles behind the read, ahead of it when negative
    @(negedge tb_top.clk);
    tb_top.drv.reads_open++;
    if (distance < 0) begin
      tb_top.drv.send(write);
      repeat (-distance) @(negedge tb_top.clk);
      tb_top.drv.send(read);
    end else begin
      tb_top.drv.send(read);
      repeat (distance) @(negedge tb_top.clk);
      tb_top.drv.send(write);
    end
    tb_top.drv.wait_reply(read, reply);
    tb_top.drv.reads_open--;
    check_reply(kind, read, reply, what, reply_ok);

    settle_event(writer, code, write.pack(), what, writer_ok, write_sent);
    reader_ok = 1;
    read_sent = -1;
    if (read_code(kind) != ERR_NONE)
      settle_event(reader, read_code(kind), read.pack(), what, reader_ok, read_sent);
    status_is(writer, 32'h1 << code, what, writer_status_ok);
    reader_want = read_code(kind) != ERR_NONE ? 32'h1 << read_code(kind) : 32'h0;
    status_is(reader, reader_want, what, reader_status_ok);
    all_ok = reply_ok && writer_ok && reader_ok && writer_status_ok && reader_status_ok;

    $display("[%0d] trial %0d: read taken %0d, write taken %0d, completion %0d, write event %0d%s",
             cycle, distance,
             taken_at.exists(read.pack()) ? taken_at[read.pack()] : -1,
             taken_at.exists(write.pack()) ? taken_at[write.pack()] : -1,
             reply != null ? reply.stamp : -1, write_sent,
             all_ok ? "" : " FAIL");
    trials++;
    if (!all_ok) begin
      failed_trials++;
      failed_at.push_back($sformatf("%0d", distance));
    end

    clear_errors(writer);
    if (read_code(kind) != ERR_NONE) clear_errors(reader);
    tb_top.idle(8);
  endtask

  task automatic sweep(form_e form, int variant, read_kind_e kind, int pass);
    string list;
    failed_at.delete();
    note($sformatf("sweep: %s behind a %s of function %0d, function %0d writing, pass %0d",
                   variant_name(form, variant), read_name(kind), reader, writer, pass));
    for (int distance = EARLIEST; distance <= FARTHEST; distance++)
      trial(form, variant, kind, distance);
    list = "";
    foreach (failed_at[i]) list = {list, " ", failed_at[i]};
    $display("EBL_SWEEP %s / %s / pass %0d: %0d distances failed%s", variant_name(form, variant),
             read_name(kind), pass, failed_at.size(), list);
  endtask

  // ==========================================================================
  // Writer states
  // ==========================================================================

  function automatic int writes_of(int f);
    int count;
    count = 0;
    foreach (tb_top.gpu.write_log[i]) if (tb_top.gpu.write_log[i].func == f) count++;
    return count;
  endfunction

  // A window write of the writer gets no B response, and its writes are
  // given up at the timeout. They stay given up until released.
  task automatic give_up_writes();
    longint begun;
    int     index;
    tb_top.drv.reg_write(0, REG_WIN_TIMEOUT, WIN_TIMEOUT_SET);
    tb_top.drv.sync(0);
    tb_top.gpu.set_func_write_hang(writer, 1);
    expect_event_hdr(writer, ERR_WIN_WR_TIMEOUT, '0);
    tb_top.drv.mmio_write(writer, 0, WIN_BASE, 32'h5EED_0000);
    begun = cycle;
    while (wanted_index(writer, ERR_WIN_WR_TIMEOUT, '0) >= 0 && cycle - begun < 4 * WIN_TIMEOUT_SET)
      @(posedge tb_top.clk);
    index = wanted_index(writer, ERR_WIN_WR_TIMEOUT, '0);
    if (index >= 0) begin
      wanted_events.delete(index);
      fail($sformatf("window write of function %0d not given up within %0d cycles", writer,
                     4 * WIN_TIMEOUT_SET));
    end else begin
      note($sformatf("window writes of function %0d given up after %0d cycles", writer,
                     cycle - begun));
    end
    clear_errors(writer);
  endtask

  task automatic release_writes();
    tb_top.gpu.set_func_write_hang(writer, 0);
    tb_top.gpu.release_hung_writes(writer, 20);
    tb_top.idle(500);
    if (tb_top.gpu.b_pending.size() != 0) fail("late B responses not taken by the block");
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  task automatic run_form(form_e form);
    bit [31:0] data;
    int        forwarded;

    note($sformatf("case: %s of function %0d behind reads of function %0d", form_name(form), writer,
                   reader));
    tb_top.drv.reg_write(reader, REG_PASID_BASE_LO, KEEP);
    tb_top.drv.sync(reader);
    clear_errors(reader);
    clear_errors(writer);
    if (form == FORM_WIN_GIVEN_UP) give_up_writes();
    forwarded = writes_of(writer);

    // Requests enter back to back, so the distance holds on the receive
    // port. The first pass keeps the controller ready in every cycle, so no
    // transmit stall moves the read's completion against the write.
    rx_gap_pct  = 0;
    rx_idle_pct = 0;
    for (int pass = 0; pass < 2; pass++) begin
      tx_ready_pct  = pass == 0 ? 100 : 90;
      err_ready_pct = pass == 0 ? 100 : 70;
      for (int variant = 0; variant < variants(form); variant++)
        for (int kind = READ_REGISTER; kind <= READ_WINDOW; kind++)
          sweep(form, variant, read_kind_e'(kind), pass);
    end
    rx_gap_pct    = 10;
    rx_idle_pct   = 5;
    tx_ready_pct  = 90;
    err_ready_pct = 70;

    // dropped requests left no trace
    tb_top.idle(200);
    if (writes_of(writer) != forwarded)
      fail($sformatf("%0d dropped writes of function %0d reached the GPU unit",
                     writes_of(writer) - forwarded, writer));
    if (form == FORM_POISONED) begin
      tb_top.drv.reg_read(writer, REG_PASID_BASE_HI, data);
      if (data != 0) fail($sformatf("poisoned writes reached PASID_BASE_HI: %h", data));
    end
    if (form == FORM_WIN_GIVEN_UP) release_writes();

    $display("EBL_MEASURE err_reg_race %0d trials, %0d failed, %0d events counted in ERR_LOST",
             trials, failed_trials, lost_counted);
  endtask

  // ==========================================================================
  // Errors among the register reads of several functions
  // ==========================================================================

  localparam int MIXED_BATCHES = 60;
  localparam int MIXED_BATCH   = 12;
  localparam int MIXED_READERS = 4;

  // Kept at module level because forked threads only read it.
  bit     mixed_stop;
  longint mixed_reads;

  function automatic bit [31:0] mixed_value(int f);
    return 32'h0004_0000 | f << 12;
  endfunction

  task automatic keep_reading(int f);
    bit [31:0] data;
    int        status;
    while (!mixed_stop) begin
      tb_top.drv.mmio_read(f, 0, REG_PASID_BASE_LO, data, status);
      if (status != CPL_SC || data != mixed_value(f))
        fail($sformatf("PASID_BASE_LO of function %0d read status %0d data %h, expected %h", f,
                       status, data, mixed_value(f)));
      mixed_reads++;
    end
  endtask

  task automatic run_mixed();
    int        writers[2];
    int        readers[$];
    ebl_tlp    sent[$];
    int        owner[$];
    int        codes[$];
    bit [31:0] want[int];
    bit        missing[int];
    bit        missed[$];
    longint    begun;
    bit        ok;
    bit        batch_ok;

    writers = '{tb_top.NF - 1, tb_top.NF - 2};
    for (int f = 1; f <= MIXED_READERS && f < writers[1]; f++) readers.push_back(f);
    note($sformatf("case: posted errors of functions %0d and %0d among reads of %0d functions",
                   writers[0], writers[1], readers.size()));
    foreach (readers[i]) tb_top.drv.reg_write(readers[i], REG_PASID_BASE_LO, mixed_value(readers[i]));
    foreach (readers[i]) tb_top.drv.sync(readers[i]);
    foreach (writers[i]) clear_errors(writers[i]);

    mixed_stop = 0;
    foreach (readers[i]) begin
      automatic int f = readers[i];
      fork
        keep_reading(f);
      join_none
    end

    for (int batch = 0; batch < MIXED_BATCHES; batch++) begin
      sent.delete();
      owner.delete();
      codes.delete();
      foreach (writers[i]) want[writers[i]] = 0;

      // random forms at random spacing
      for (int i = 0; i < MIXED_BATCH; i++) begin
        ebl_tlp tlp;
        form_e  form;
        int     f;
        f    = writers[$urandom_range(1, 0)];
        form = form_e'($urandom_range(int'(FORM_DOORBELL_BYTES), int'(FORM_CA_SENT)));
        tlp  = make_write(f, form, $urandom_range(variants(form) - 1, 0), serial++);
        expect_event_hdr(f, form_code(form), tlp.pack());
        sent.push_back(tlp);
        owner.push_back(f);
        codes.push_back(form_code(form));
        want[f] |= 32'h1 << form_code(form);
        tb_top.drv.send(tlp);
        tb_top.idle($urandom_range(12, 0));
      end

      // every event sent, or counted in ERR_LOST of its function
      begun = cycle;
      forever begin
        int open;
        open = 0;
        foreach (sent[i]) if (wanted_index(owner[i], codes[i], sent[i].pack()) >= 0) open++;
        if (open == 0 || cycle - begun >= EVENT_WAIT) break;
        @(posedge tb_top.clk);
      end
      missing.delete();
      missed.delete();
      foreach (sent[i]) begin
        int index;
        index = wanted_index(owner[i], codes[i], sent[i].pack());
        missed.push_back(index >= 0);
        if (index < 0) continue;
        wanted_events.delete(index);
        missing[owner[i]] = 1;
      end
      batch_ok = 1;
      foreach (missing[f]) begin
        bit [31:0] lost;
        tb_top.drv.reg_read(f, REG_ERR_LOST, lost);
        if (lost[0]) begin
          lost_counted++;
          note($sformatf("batch %0d: events of function %0d counted in ERR_LOST", batch, f));
          tb_top.drv.reg_write(f, REG_ERR_LOST, ALL_ONES);
          continue;
        end
        batch_ok = 0;
        foreach (sent[i])
          if (owner[i] == f && missed[i])
            fail($sformatf("batch %0d: event of code %0d of function %0d neither sent on err_* nor counted in ERR_LOST: %s",
                           batch, codes[i], f, sent[i].sprint()));
      end
      foreach (writers[i]) begin
        status_is(writers[i], want[writers[i]], $sformatf("batch %0d", batch), ok);
        batch_ok &= ok;
        clear_errors(writers[i]);
      end
      trials++;
      if (!batch_ok) failed_trials++;
    end

    mixed_stop = 1;
    while (tb_top.drv.reads_open != 0) @(posedge tb_top.clk);
    $display("EBL_MEASURE err_reg_race %0d batches of %0d posted errors, %0d register reads, %0d batches failed, %0d with ERR_LOST",
             MIXED_BATCHES, MIXED_BATCH, mixed_reads, failed_trials, lost_counted);
  endtask

  // ==========================================================================
  // Run one case
  // ==========================================================================

  initial begin
    case_select("test_err_reg_race_ca_sent");
    watching = 1;
    tb_top.start(20, 120);
    writer = tb_top.NF - 1;
    reader = tb_top.NF > 25 ? 25 : 1;
    if (reader >= writer) fail($sformatf("%s needs two VFs", case_name));

    // tables initialized
    tb_top.idle(2000);

    case (case_name)
      "test_err_reg_race_ca_sent":       run_form(FORM_CA_SENT);
      "test_err_reg_race_unmapped_wr":   run_form(FORM_UNMAPPED_WR);
      "test_err_reg_race_ur_message":    run_form(FORM_UR_MESSAGE);
      "test_err_reg_race_poisoned":      run_form(FORM_POISONED);
      "test_err_reg_race_doorbell_bytes": run_form(FORM_DOORBELL_BYTES);
      "test_err_reg_race_win_given_up":  run_form(FORM_WIN_GIVEN_UP);
      "test_err_reg_race_mixed":         run_mixed();
      default: fail($sformatf("no case %s", case_name));
    endcase
    tb_top.finish_test();
  end

endmodule
