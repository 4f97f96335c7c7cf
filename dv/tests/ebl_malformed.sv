// ============================================================================
// ebl_malformed.sv : malformed and unsupported host TLPs
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam bit [31:0] GUARD = 32'h0BAD_0000;

  int func;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic ebl_tlp guard_write(int words);
    ebl_tlp tlp;
    tlp = tb_top.drv.host_request(1'b1, func, 0, int'(REG_PASID_BASE_LO), 4 * words);
    for (int i = 0; i < words; i++) tlp.payload.push_back(GUARD | i);
    return tlp;
  endfunction

  // the TLP is dropped with its header logged, and the block still answers
  task automatic expect_dropped(string kind, ebl_tlp tlp, int code = ERR_MALFORMED);
    bit [31:0] data;
    int        errors;
    errors = error_count;
    tb_top.drv.reg_write(func, REG_PASID_BASE_LO, 32'h0000_1000);
    expect_event_hdr(tlp.func, code, tlp.pack());
    tb_top.drv.send(tlp);
    tb_top.drv.sync(func);
    tb_top.drv.reg_read(func, REG_PASID_BASE_LO, data);
    if (data[31:16] == GUARD[31:16]) fail($sformatf("%s: the dropped write reached the register", kind));
    tb_top.idle(400);
    foreach (wanted_events[i])
      if (wanted_events[i].code == code && wanted_events[i].check_hdr) begin
        fail($sformatf("%s: no event %0d with the TLP's header", kind, code));
        wanted_events.delete(i);
        break;
      end
    $display("EBL_CASE malformed_%s %s", kind, error_count == errors ? "PASS" : "FAIL");
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  initial begin
    ebl_tlp tlp;
    ebl_tlp reply;
    int     errors;

    tb_top.test_name = "malformed";
    tb_top.start();
    func = tb_top.NF > 1 ? 1 : 0;
    tb_top.ctl.set_sizes(func, 128, 512);
    tb_top.idle(20);
    tb_top.drv.reg_write(func, REG_PASID_BASE_LO, 32'h0000_1000);
    tb_top.drv.sync(func);

    // length against the payload carried
    tlp = guard_write(2);
    void'(tlp.payload.pop_back());
    expect_dropped("length_payload", tlp);

    // payload above MPS
    tlp = tb_top.drv.host_request(1'b1, func, 0, 16'h2000, 132);
    for (int i = 0; i < 33; i++) tlp.payload.push_back(GUARD | i);
    expect_dropped("above_mps", tlp);

    // request across a 4 KB boundary
    tlp = tb_top.drv.host_request(1'b1, func, 0, 16'h2FFC, 8);
    tlp.payload.push_back(GUARD);
    tlp.payload.push_back(GUARD);
    expect_dropped("cross_4k", tlp);

    // byte enables
    tlp = guard_write(1);
    tlp.last_be = 4'hF;
    expect_dropped("last_be_single_dw", tlp);
    tlp = guard_write(2);
    tlp.last_be = 4'h0;
    expect_dropped("last_be_zero", tlp);
    tlp = guard_write(2);
    tlp.first_be = 4'h0;
    expect_dropped("first_be_zero", tlp);

    // 4DW header for an address below 4 GB
    tlp = guard_write(1);
    tlp.fmt = FMT_4DW_DATA;
    expect_dropped("4dw_low_address", tlp);

    // requests of any traffic class are served
    errors = error_count;
    tlp = tb_top.drv.host_request(1'b1, func, 0, int'(REG_PASID_BASE_LO), 4);
    tlp.tc = 3'd5;
    tlp.payload.push_back(32'h0004_5000);
    tb_top.drv.send(tlp);
    tlp = tb_top.drv.host_request(1'b0, func, 0, int'(REG_PASID_BASE_LO), 4);
    tlp.tc = 3'd7;
    tb_top.drv.send(tlp);
    tb_top.drv.wait_reply(tlp, reply);
    if (reply == null) begin
      fail("TC 7 read: no completion");
    end else begin
      tb_top.drv.check_reply_header(tlp, reply, func);
      if (reply.status != CPL_SC || reply.payload.size() == 0 || reply.payload[0] != 32'h0004_5000)
        fail($sformatf("TC 5 write then TC 7 read of PASID_BASE_LO answered %s", reply.sprint()));
    end
    tb_top.idle(400);
    $display("EBL_CASE request_traffic_class %s", error_count == errors ? "PASS" : "FAIL");

    // completion with a traffic class other than 0
    tlp = new();
    tlp.fmt        = FMT_3DW_DATA;
    tlp.pkt_type   = TYPE_CPL;
    tlp.tc         = 3'd2;
    tlp.length     = 10'd16;
    tlp.requester  = func_rid(func);
    tlp.tag        = 10'(tb_top.NUM_TAGS + INT_TAGS + 6);
    tlp.byte_count = 12'd64;
    tlp.func       = func;
    for (int i = 0; i < 16; i++) tlp.payload.push_back(GUARD | i);
    expect_dropped("completion_traffic_class", tlp);

    // reserved type
    tlp = guard_write(1);
    tlp.pkt_type = 5'b11011;
    expect_dropped("reserved_type", tlp);

    // completion longer than 512 bytes, for a read of the function
    tlp = new();
    tlp.fmt        = FMT_3DW_DATA;
    tlp.pkt_type   = TYPE_CPL;
    tlp.length     = 10'd132;
    tlp.requester  = func_rid(func);
    tlp.tag        = 10'(tb_top.NUM_TAGS + INT_TAGS + 5);
    tlp.byte_count = 12'd528;
    tlp.func       = func;
    for (int i = 0; i < 132; i++) tlp.payload.push_back(GUARD | i);
    expect_dropped("completion_above_512", tlp);

    // poisoned write to a register
    tlp = guard_write(1);
    tlp.ep = 1'b1;
    expect_dropped("poisoned_write", tlp, ERR_POISONED_REQ);

    // I/O write answered UR, byte count 4 and lower address 0
    errors = error_count;
    tlp = tb_top.drv.host_request(1'b1, func, 0, int'(REG_PASID_BASE_LO) + 2, 1);
    tlp.pkt_type = TYPE_IO;
    tlp.payload.push_back(GUARD);
    expect_event(func, ERR_UR_REQUEST);
    tb_top.drv.send(tlp);
    tb_top.drv.wait_reply(tlp, reply);
    if (reply == null) begin
      fail("I/O write: no completion");
    end else if (reply.status != CPL_UR || reply.has_data() || reply.bc_bytes() != 4 ||
               reply.lower_addr != 0 || reply.completer != func_rid(func) ||
               reply.tag != tlp.tag || reply.requester != tlp.requester) begin
      fail($sformatf("I/O write answered %s", reply.sprint()));
    end
    $display("EBL_CASE unsupported_io_write %s", error_count == errors ? "PASS" : "FAIL");

    // a vendor-defined type 1 message is dropped without an event
    errors = error_count;
    tlp = new();
    tlp.fmt       = FMT_4DW_NODATA;
    // vendor-defined type 1, terminated at the receiver
    tlp.pkt_type  = 5'b10100;
    tlp.first_be  = 4'hF;
    tlp.last_be   = 4'h7;
    tlp.requester = HOST_RID;
    tlp.func      = func;
    tb_top.drv.send(tlp);
    tb_top.drv.sync(func);
    tb_top.idle(400);
    $display("EBL_CASE message_vendor1_dropped %s", error_count == errors ? "PASS" : "FAIL");

    // any other message is dropped and logged, here vendor-defined type 0
    errors = error_count;
    tlp = new();
    tlp.fmt       = FMT_4DW_NODATA;
    tlp.pkt_type  = 5'b10100;
    tlp.first_be  = 4'hE;
    tlp.last_be   = 4'h7;
    tlp.requester = HOST_RID;
    tlp.func      = func;
    expect_event_hdr(func, ERR_UR_REQUEST, tlp.pack());
    tb_top.drv.send(tlp);
    tb_top.drv.sync(func);
    tb_top.idle(400);
    foreach (wanted_events[i])
      if (wanted_events[i].code == ERR_UR_REQUEST && wanted_events[i].check_hdr) begin
        fail("vendor-defined type 0 message: no UR_REQUEST event with its header");
        wanted_events.delete(i);
        break;
      end
    $display("EBL_CASE message_other_logged %s", error_count == errors ? "PASS" : "FAIL");

    tb_top.finish_test();
  end

endmodule
