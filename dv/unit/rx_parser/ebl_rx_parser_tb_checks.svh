// ============================================================================
// ebl_rx_parser_tb_checks.svh : checks of requests, completion lanes and error events
// ============================================================================

  // ==========================================================================
  // Host requests
  // ==========================================================================

  int ready_percent;

  int log_ready_percent;

  always @(posedge clk) begin
    if (!rst_n) begin
      hreq.ready <= 1'b0;
      cpl.ready  <= 1'b0;
      log_ready  <= 1'b0;
    end else begin
      hreq.ready <= $urandom_range(99) < ready_percent;
      cpl.ready  <= $urandom_range(99) < ready_percent;
      log_ready  <= $urandom_range(99) < log_ready_percent;
    end
  end

  function automatic ebl_req_hdr_t expected_req(input tlp_vector_t vector);
    ebl_req_hdr_t header;
    header.fmt       = vector.fmt;
    header.pkt_type  = vector.pkt_type;
    header.tc        = vector.tc;
    header.attr      = vector.attr;
    header.td        = vector.td;
    header.ep        = vector.ep;
    header.length    = vector.length;
    header.requester = vector.requester;
    header.tag       = vector.tag;
    header.last_be   = vector.last_be;
    header.first_be  = vector.first_be;
    header.addr      = vector.addr;
    return header;
  endfunction

  function automatic void check_request();
    tlp_t           tlp;
    tlp_vector_t    vector;
    ebl_req_hdr_t   want;
    ebl_hreq_kind_e kind;
    int             dws;

    // a poisoned write may be dropped and logged instead
    while (want_req.size() != 0 && tlps[want_req[0]].legal
           && vectors[tlps[want_req[0]].vector].ep && has_data(
        vectors[tlps[want_req[0]].vector]
    ) && hreq.raw_hdr != vectors[tlps[want_req[0]].vector].header) begin
      poisoned.push_back(want_req.pop_front());
    end
    if (want_req.size() == 0) begin
      fail($sformatf("request with header %h was not sent", hreq.raw_hdr));
      return;
    end

    tlp    = tlps[want_req.pop_front()];
    vector = vectors[tlp.vector];
    want   = expected_req(vector);
    kind   = has_data(vector) ? HREQ_MWR : HREQ_MRD;
    seen_req++;
    if (vector.ep) begin
      poisoned_forwarded++;
    end

    if (hreq.hdr != want) begin
      fail($sformatf(
           "%s segment %0d decoded request %p, expected %p",
           vector.label,
           tlp.position % SEGS,
           hreq.hdr,
           want
           ));
    end
    if (hreq.raw_hdr != vector.header) begin
      fail($sformatf("%s raw header %h, expected %h", vector.label, hreq.raw_hdr, vector.header));
    end
    if (hreq.kind != kind) begin
      fail($sformatf("%s kind %s, expected %s", vector.label, hreq.kind.name(), kind.name()));
    end
    if (hreq.func != FUNC_W'(tlp.func) || hreq.bar != '0) begin
      fail($sformatf("%s function %0d bar %0d, expected %0d and 0", vector.label, hreq.func,
                     hreq.bar, tlp.func));
    end
    dws = payload_dws(vector);
    for (int i = 0; i < 2 && i < dws; i++) begin
      if (hreq.data[32*i+:32] != payload_dw(tlp.serial, i)) begin
        fail($sformatf(
             "%s data DW %0d is %h, expected %h",
             vector.label,
             i,
             hreq.data[32*i+:32],
             payload_dw(
                 tlp.serial, i
             )
             ));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && hreq.valid && hreq.ready) begin
      check_request();
    end
  end

  // ==========================================================================
  // Completion lanes
  // ==========================================================================

  int piece_index;

  function automatic ebl_cpl_hdr_t expected_cpl(input tlp_vector_t vector);
    ebl_cpl_hdr_t header;
    header.completer  = vector.completer;
    header.status     = vector.status;
    header.bcm        = vector.header[44];
    header.byte_count = vector.byte_count;
    header.requester  = vector.requester;
    header.tag        = vector.tag;
    header.lower_addr = vector.lower_addr;
    header.length     = vector.length;
    header.ep         = vector.ep;
    header.tc         = vector.tc;
    header.attr       = vector.attr;
    return header;
  endfunction

  function automatic void check_piece(input int lane);
    tlp_t         tlp;
    tlp_vector_t  vector;
    ebl_cpl_hdr_t want;
    int           dws;
    int           pieces;
    int           count;

    if (want_cpl.size() == 0) begin
      fail($sformatf("completion piece with header %h was not sent", cpl.raw_hdr[lane]));
      return;
    end
    tlp    = tlps[want_cpl[0]];
    vector = vectors[tlp.vector];
    want   = expected_cpl(vector);
    dws    = payload_dws(vector);
    pieces = (dws == 0) ? 1 : (dws + SEG_DW - 1) / SEG_DW;

    if (cpl.hdr[lane] != want) begin
      fail($sformatf(
           "%s segment %0d piece %0d decoded completion %p, expected %p",
           vector.label,
           tlp.position % SEGS,
           piece_index,
           cpl.hdr[lane],
           want
           ));
    end
    if (cpl.raw_hdr[lane] != vector.header) begin
      fail($sformatf("%s raw header %h, expected %h", vector.label, cpl.raw_hdr[lane],
                     vector.header));
    end
    if (cpl.piece[lane] != 4'(piece_index) || cpl.first[lane] != (piece_index == 0)
        || cpl.last[lane] != (piece_index == pieces - 1)) begin
      fail($sformatf(
           "%s piece %0d first %0d last %0d, expected piece %0d of %0d",
           vector.label,
           cpl.piece[lane],
           cpl.first[lane],
           cpl.last[lane],
           piece_index,
           pieces
           ));
    end
    if (cpl.malformed[lane]) begin
      fail($sformatf("%s marked malformed", vector.label));
    end

    count = dws - SEG_DW * piece_index;
    count = (count > SEG_DW) ? SEG_DW : count;
    if (cpl.last[lane] && dws != 0 && cpl.last_dw[lane] != DWIDX_W'(count - 1)) begin
      fail($sformatf("%s last DW %0d, expected %0d", vector.label, cpl.last_dw[lane], count - 1));
    end
    for (int i = 0; i < count; i++) begin
      if (cpl.data[lane][32*i+:32] != payload_dw(tlp.serial, SEG_DW * piece_index + i)) begin
        fail($sformatf(
             "%s payload DW %0d is %h, expected %h",
             vector.label,
             SEG_DW * piece_index + i,
             cpl.data[lane][32*i+:32],
             payload_dw(
                 tlp.serial, SEG_DW * piece_index + i
             )
             ));
        break;
      end
    end

    if (piece_index == pieces - 1) begin
      void'(want_cpl.pop_front());
      piece_index = 0;
      seen_cpl++;
    end else begin
      piece_index++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      piece_index = 0;
    end else if (cpl.ready) begin
      for (int lane = 0; lane < SEGS; lane++) begin
        if (cpl.valid[lane]) begin
          check_piece(lane);
        end
      end
    end
  end

  // ==========================================================================
  // Error events
  // ==========================================================================

  function automatic int find_serial(ref int list[$], input logic [HDR_W-1:0] hdr);
    foreach (list[i]) begin
      if (vectors[tlps[list[i]].vector].header == hdr) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic void check_event(input logic [FUNC_W-1:0] ev_func, input ebl_err_code_e code,
                                      input logic [HDR_W-1:0] hdr);
    int position;
    int serial;

    position = find_serial(want_event, hdr);
    if (position >= 0) begin
      serial = want_event[position];
      want_event.delete(position);
      seen_event++;
      if (code != ERR_MALFORMED) begin
        fail($sformatf(
             "%s logged %s, expected ERR_MALFORMED", vectors[tlps[serial].vector].label, code.name()
             ));
      end
      return;
    end

    // a poisoned write dropped by the parser
    if (code == ERR_POISONED_REQ) begin
      position = find_serial(poisoned, hdr);
      if (position < 0) begin
        position = find_serial(want_req, hdr);
        if (position >= 0 && vectors[tlps[want_req[position]].vector].ep) begin
          poisoned.push_back(want_req[position]);
          want_req.delete(position);
          position = find_serial(poisoned, hdr);
        end else begin
          position = -1;
        end
      end
      if (position >= 0) begin
        poisoned.delete(position);
        poisoned_logged++;
        return;
      end
    end

    fail($sformatf("event %s for header %h, none expected", code.name(), hdr));
  endfunction

  // per function: events from the parser, events sent by the logger and the
  // first event, segment 0 before segment 1 in one cycle
  int                        raised    [NF];
  int                        sent      [NF];
  bit                        first_seen[NF];
  ebl_err_code_e             first_code[NF];
  logic          [HDR_W-1:0] first_hdr [NF];

  function automatic void note_event(input logic [FUNC_W-1:0] ev_func, input ebl_err_code_e code,
                                     input logic [HDR_W-1:0] hdr);
    if (int'(ev_func) >= NF) begin
      fail($sformatf("event for function %0d", ev_func));
      return;
    end
    raised[ev_func]++;
    if (!first_seen[ev_func]) begin
      first_seen[ev_func] = 1'b1;
      first_code[ev_func] = code;
      first_hdr[ev_func]  = hdr;
    end
    check_event(ev_func, code, hdr);
  endfunction

  always @(posedge clk) begin
    if (rst_n && err0.valid) begin
      note_event(err0.func, err0.code, err0.hdr);
    end
    if (rst_n && err1.valid) begin
      note_event(err1.func, err1.code, err1.hdr);
    end
    if (rst_n && log_valid && log_ready) begin
      sent[log_func]++;
    end
  end

  // ==========================================================================
  // Logger registers
  // ==========================================================================

  task automatic reg_access(input bit write, input int func_number, input logic [REG_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata);
    regs.req_valid <= 1'b1;
    regs.req_write <= write;
    regs.req_func  <= FUNC_W'(func_number);
    regs.req_addr  <= addr;
    regs.req_wdata <= wdata;
    regs.req_be    <= 4'hF;
    @(posedge clk);
    while (!regs.req_ready) begin
      @(posedge clk);
    end
    regs.req_valid <= 1'b0;
    while (!regs.rsp_valid) begin
      @(posedge clk);
    end
    rdata = regs.rsp_rdata;
    if (regs.rsp_err) begin
      fail($sformatf("register %h of function %0d answered with an error", addr, func_number));
    end
  endtask

  // Every event reached the controller or set ERR_LOST, the status holds
  // every code, and the capture holds the function's first event.
  task automatic check_logger(input bit want_lost);
    logic [31:0] value;
    logic [HDR_W-1:0] hdr;
    int lost_functions;
    lost_functions = 0;
    for (int f = 0; f < NF; f++) begin
      reg_access(1'b0, f, REG_ERR_LOST, '0, value);
      lost_functions += int'(value[0]);
      if (sent[f] > raised[f]) begin
        fail($sformatf("function %0d: %0d events sent, %0d raised", f, sent[f], raised[f]));
      end else if (sent[f] < raised[f] && !value[0]) begin
        fail($sformatf(
             "function %0d: %0d of %0d events sent and ERR_LOST clear", f, sent[f], raised[f]));
      end
      if (!first_seen[f]) begin
        continue;
      end
      reg_access(1'b0, f, REG_ERR_STATUS, '0, value);
      if (!value[first_code[f]]) begin
        fail($sformatf("function %0d: ERR_STATUS %h without code %0d", f, value, first_code[f]));
      end
      reg_access(1'b0, f, REG_ERR_FIRST, '0, value);
      if (value != {1'b1, 26'd0, 5'(first_code[f])}) begin
        fail($sformatf("function %0d: ERR_FIRST %h, expected code %0d", f, value, first_code[f]));
      end
      for (int d = 0; d < 4; d++) begin
        reg_access(1'b0, f, REG_ERR_HDR0 + REG_ADDR_W'(4 * d), '0, value);
        hdr[32*d+:32] = value;
      end
      if (hdr != first_hdr[f]) begin
        fail($sformatf("function %0d: captured header %h, first event %h", f, hdr, first_hdr[f]));
      end
    end
    if (want_lost && lost_functions == 0) begin
      fail("the flood set no ERR_LOST");
    end
    $display("events raised %0d, sent %0d, functions with ERR_LOST %0d", raised.sum(), sent.sum(),
             lost_functions);
  endtask
