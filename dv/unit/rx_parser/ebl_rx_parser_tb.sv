// ============================================================================
// ebl_rx_parser_tb.sv : receive parser against the TLP header vectors
// ============================================================================

`timescale 1ns / 1ps

module ebl_rx_parser_tb;

  import ebl_pkg::*;
  import ebl_tlp_vec_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int NF = 5;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int DRAIN_CYCLES = 20000;
  localparam int MAX_FAILS = 40;

  // ==========================================================================
  // Clock, reset and interfaces
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  int   cycle;
  int   fails;

  always #1 clk = ~clk;

  ebl_ctl_rx_if ctl ();
  ebl_func_if #(.NF(NF)) func ();
  ebl_hreq_if hreq ();
  ebl_cpl_lane_if cpl ();
  ebl_err_ev_if err0 ();
  ebl_err_ev_if err1 ();
  ebl_err_ev_if idle_mmio ();
  ebl_err_ev_if idle_cpl0 ();
  ebl_err_ev_if idle_cpl1 ();
  ebl_err_ev_if idle_tmo ();
  ebl_reg_if regs ();

  ebl_rx_parser #(
      .NF(NF)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl),
      .func (func),
      .hreq (hreq),
      .cpl  (cpl),
      .err0 (err0),
      .err1 (err1)
  );

  // the logger behind the parser, its other sources idle
  logic [    NF-1:0] log_ack;
  logic              log_valid;
  logic              log_ready;
  logic [FUNC_W-1:0] log_func;
  logic [       4:0] log_code;
  logic [ HDR_W-1:0] log_hdr;

  assign idle_mmio.valid = 1'b0;
  assign idle_mmio.func  = '0;
  assign idle_mmio.code  = ERR_NONE;
  assign idle_mmio.hdr   = '0;
  assign idle_cpl0.valid = 1'b0;
  assign idle_cpl0.func  = '0;
  assign idle_cpl0.code  = ERR_NONE;
  assign idle_cpl0.hdr   = '0;
  assign idle_cpl1.valid = 1'b0;
  assign idle_cpl1.func  = '0;
  assign idle_cpl1.code  = ERR_NONE;
  assign idle_cpl1.hdr   = '0;
  assign idle_tmo.valid  = 1'b0;
  assign idle_tmo.func   = '0;
  assign idle_tmo.code   = ERR_NONE;
  assign idle_tmo.hdr    = '0;

  ebl_err_log #(
      .NF(NF)
  ) u_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .func     (func),
      .flr_ack  (log_ack),
      .regs     (regs),
      .ev_rx0   (err0),
      .ev_rx1   (err1),
      .ev_mmio  (idle_mmio),
      .ev_cpl0  (idle_cpl0),
      .ev_cpl1  (idle_cpl1),
      .ev_tmo   (idle_tmo),
      .err_valid(log_valid),
      .err_ready(log_ready),
      .err_func (log_func),
      .err_code (log_code),
      .err_hdr  (log_hdr)
  );

  // ==========================================================================
  // Failures and watchdog
  // ==========================================================================

  function automatic void fail(input string reason);
    $display("EBL_TEST_FAIL %s (cycle %0d)", reason, cycle);
    $error("%s", reason);
    fails++;
    if (fails >= MAX_FAILS) begin
      $display("EBL_TEST_FAIL too many failures");
      $finish;
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("EBL_TEST_FAIL watchdog");
      $error("watchdog");
      $finish;
    end
  end

  // ==========================================================================
  // Vectors and the TLPs made of them
  // ==========================================================================

  typedef struct {
    int vector;
    int serial;
    int func;
    int position;
    bit legal;
  } tlp_t;

  typedef struct {
    bit                 sop;
    bit                 eop;
    bit                 nonposted;
    bit                 illegal;
    logic [DWIDX_W-1:0] last_dw;
    logic [HDR_W-1:0]   hdr;
    logic [FUNC_W-1:0]  func;
    logic [SEG_W-1:0]   data;
  } segment_t;

  tlp_vector_t vectors            [   $];
  tlp_t        tlps               [   $];
  segment_t    segments           [   $];

  // per-TLP checks still open
  int          want_req           [   $];
  int          want_cpl           [   $];
  int          want_event         [   $];
  int          poisoned           [   $];

  int          seen_req;
  int          seen_cpl;
  int          seen_event;
  int          poisoned_forwarded;
  int          poisoned_logged;
  int          starts_in          [SEGS];
  int          straddled;

  function automatic logic [31:0] payload_dw(input int serial, input int index);
    return {8'hA5 ^ 8'(serial), 8'(serial >> 8), 16'(index)};
  endfunction

  // The checks of section 8.1 of the interface spec that these vectors can
  // reach: a completion must have TC 0, a defined status, and data exactly
  // when its status is successful. Requests of any TC are accepted.
  function automatic bit rx_legal(input tlp_vector_t v);
    bit known_status;
    if (!is_completion(v)) begin
      return v.pkt_type == TYPE_MEM && !v.fmt[2];
    end
    known_status = v.status inside {CPL_SC, CPL_UR, CPL_CRS, CPL_CA};
    return v.tc == '0 && known_status && (has_data(v) == (v.status == CPL_SC));
  endfunction

  function automatic void add_tlp(input int index, input int position);
    tlp_t     t;
    segment_t s;
    int       dws;
    int       pieces;

    t.vector   = index;
    t.serial   = tlps.size();
    t.func     = t.serial % NF;
    t.position = position;
    t.legal    = rx_legal(vectors[index]);
    tlps.push_back(t);

    dws    = payload_dws(vectors[index]);
    pieces = (dws == 0) ? 1 : (dws + SEG_DW - 1) / SEG_DW;
    if (pieces > 1 && (position + pieces - 1) / SEGS != position / SEGS) begin
      straddled++;
    end
    starts_in[position%SEGS]++;

    for (int p = 0; p < pieces; p++) begin
      s.sop       = p == 0;
      s.eop       = p == pieces - 1;
      s.nonposted = p == 0 && !is_completion(vectors[index]) && !has_data(vectors[index]);
      s.illegal   = p == 0 && !t.legal;
      s.last_dw   = (s.eop && dws != 0) ? DWIDX_W'((dws - 1) % SEG_DW) : '0;
      s.hdr       = s.sop ? vectors[index].header : '0;
      s.func      = FUNC_W'(t.func);
      s.data      = '0;
      for (int i = 0; i < SEG_DW && SEG_DW * p + i < dws; i++) begin
        s.data[32*i+:32] = payload_dw(t.serial, SEG_DW * p + i);
      end
      segments.push_back(s);
    end

    if (!t.legal) begin
      want_event.push_back(t.serial);
    end else if (is_completion(vectors[index])) begin
      want_cpl.push_back(t.serial);
    end else begin
      want_req.push_back(t.serial);
    end
  endfunction

  // ==========================================================================
  // Controller: receive stream
  // ==========================================================================

  int gap_percent;
  int beat_count;
  int hold_cycles;

  always @(posedge clk) begin
    bit load;
    if (!rst_n) begin
      ctl.valid <= 1'b0;
      ctl.sop   <= '0;
      ctl.eop   <= '0;
      beat_count  = 0;
      hold_cycles = 0;
    end else begin
      if (hold_cycles != 0) begin
        hold_cycles--;
      end
      if (ctl.valid && ctl.ready) begin
        void'(segments.pop_front());
        if (beat_count == SEGS) begin
          void'(segments.pop_front());
        end
      end

      // valid holds its beat until it is taken
      if (!(ctl.valid && !ctl.ready)) begin
        beat_count = (segments.size() >= SEGS) ? SEGS : segments.size();
        load       = beat_count != 0 && hold_cycles == 0 && $urandom_range(99) >= gap_percent;
        for (int s = 0; s < beat_count; s++) begin
          if (segments[s].nonposted && !ctl.np_ready) begin
            load = 1'b0;
          end
        end
        ctl.valid <= load;
        for (int s = 0; s < SEGS; s++) begin
          if (load && s < beat_count) begin
            ctl.sop[s]               <= segments[s].sop;
            ctl.eop[s]               <= segments[s].eop;
            ctl.last_dw[s]           <= segments[s].last_dw;
            ctl.hdr[s]               <= segments[s].hdr;
            ctl.func[s]              <= segments[s].func;
            ctl.bar[s]               <= '0;
            ctl.data[SEG_W*s+:SEG_W] <= segments[s].data;
          end else begin
            ctl.sop[s]               <= 1'b0;
            ctl.eop[s]               <= 1'b0;
            ctl.last_dw[s]           <= '0;
            ctl.hdr[s]               <= '0;
            ctl.func[s]              <= '0;
            ctl.bar[s]               <= '0;
            ctl.data[SEG_W*s+:SEG_W] <= '0;
          end
        end
      end
    end
  end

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

  function automatic ebl_req_hdr_t expected_req(input tlp_vector_t v);
    ebl_req_hdr_t h;
    h.fmt       = v.fmt;
    h.pkt_type  = v.pkt_type;
    h.tc        = v.tc;
    h.attr      = v.attr;
    h.td        = v.td;
    h.ep        = v.ep;
    h.length    = v.length;
    h.requester = v.requester;
    h.tag       = v.tag;
    h.last_be   = v.last_be;
    h.first_be  = v.first_be;
    h.addr      = v.addr;
    return h;
  endfunction

  function automatic void check_request();
    tlp_t           t;
    tlp_vector_t    v;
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

    t    = tlps[want_req.pop_front()];
    v    = vectors[t.vector];
    want = expected_req(v);
    kind = has_data(v) ? HREQ_MWR : HREQ_MRD;
    seen_req++;
    if (v.ep) begin
      poisoned_forwarded++;
    end

    if (hreq.hdr != want) begin
      fail($sformatf(
           "%s segment %0d decoded request %p, expected %p",
           v.label,
           t.position % SEGS,
           hreq.hdr,
           want
           ));
    end
    if (hreq.raw_hdr != v.header) begin
      fail($sformatf("%s raw header %h, expected %h", v.label, hreq.raw_hdr, v.header));
    end
    if (hreq.kind != kind) begin
      fail($sformatf("%s kind %s, expected %s", v.label, hreq.kind.name(), kind.name()));
    end
    if (hreq.func != FUNC_W'(t.func) || hreq.bar != '0) begin
      fail($sformatf(
           "%s function %0d bar %0d, expected %0d and 0", v.label, hreq.func, hreq.bar, t.func));
    end
    dws = payload_dws(v);
    for (int i = 0; i < 2 && i < dws; i++) begin
      if (hreq.data[32*i+:32] != payload_dw(t.serial, i)) begin
        fail($sformatf(
             "%s data DW %0d is %h, expected %h",
             v.label,
             i,
             hreq.data[32*i+:32],
             payload_dw(
                 t.serial, i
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

  function automatic ebl_cpl_hdr_t expected_cpl(input tlp_vector_t v);
    ebl_cpl_hdr_t h;
    h.completer  = v.completer;
    h.status     = v.status;
    h.bcm        = v.header[44];
    h.byte_count = v.byte_count;
    h.requester  = v.requester;
    h.tag        = v.tag;
    h.lower_addr = v.lower_addr;
    h.length     = v.length;
    h.ep         = v.ep;
    h.tc         = v.tc;
    h.attr       = v.attr;
    return h;
  endfunction

  function automatic void check_piece(input int lane);
    tlp_t         t;
    tlp_vector_t  v;
    ebl_cpl_hdr_t want;
    int           dws;
    int           pieces;
    int           count;

    if (want_cpl.size() == 0) begin
      fail($sformatf("completion piece with header %h was not sent", cpl.raw_hdr[lane]));
      return;
    end
    t      = tlps[want_cpl[0]];
    v      = vectors[t.vector];
    want   = expected_cpl(v);
    dws    = payload_dws(v);
    pieces = (dws == 0) ? 1 : (dws + SEG_DW - 1) / SEG_DW;

    if (cpl.hdr[lane] != want) begin
      fail($sformatf(
           "%s segment %0d piece %0d decoded completion %p, expected %p",
           v.label,
           t.position % SEGS,
           piece_index,
           cpl.hdr[lane],
           want
           ));
    end
    if (cpl.raw_hdr[lane] != v.header) begin
      fail($sformatf("%s raw header %h, expected %h", v.label, cpl.raw_hdr[lane], v.header));
    end
    if (cpl.piece[lane] != 4'(piece_index) || cpl.first[lane] != (piece_index == 0)
        || cpl.last[lane] != (piece_index == pieces - 1)) begin
      fail($sformatf(
           "%s piece %0d first %0d last %0d, expected piece %0d of %0d",
           v.label,
           cpl.piece[lane],
           cpl.first[lane],
           cpl.last[lane],
           piece_index,
           pieces
           ));
    end
    if (cpl.malformed[lane]) begin
      fail($sformatf("%s marked malformed", v.label));
    end

    count = dws - SEG_DW * piece_index;
    count = (count > SEG_DW) ? SEG_DW : count;
    if (cpl.last[lane] && dws != 0 && cpl.last_dw[lane] != DWIDX_W'(count - 1)) begin
      fail($sformatf("%s last DW %0d, expected %0d", v.label, cpl.last_dw[lane], count - 1));
    end
    for (int i = 0; i < count; i++) begin
      if (cpl.data[lane][32*i+:32] != payload_dw(t.serial, SEG_DW * piece_index + i)) begin
        fail($sformatf(
             "%s payload DW %0d is %h, expected %h",
             v.label,
             SEG_DW * piece_index + i,
             cpl.data[lane][32*i+:32],
             payload_dw(
                 t.serial, SEG_DW * piece_index + i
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

  task automatic reg_access(input bit write, input int fn, input logic [REG_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata);
    regs.req_valid <= 1'b1;
    regs.req_write <= write;
    regs.req_func  <= FUNC_W'(fn);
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
      fail($sformatf("register %h of function %0d answered with an error", addr, fn));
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

  // ==========================================================================
  // Flood of malformed TLPs
  // ==========================================================================

  // Two one-segment TLPs a beat, malformed ones with a good completion in
  // every fourth beat, while the logger drains one event in three cycles.
  localparam int FLOOD_BEATS = 4000;

  bit flooding;
  int refused;

  always @(posedge clk) begin
    if (rst_n && flooding && ctl.valid && !ctl.ready) begin
      refused++;
    end
  end

  task automatic run_flood(inout int position);
    int bad[$];
    int good[$];
    int start;
    int floods;

    foreach (vectors[i]) begin
      if (payload_dws(vectors[i]) > SEG_DW) begin
        continue;
      end
      if (!rx_legal(vectors[i]) && is_completion(vectors[i])) begin
        bad.push_back(i);
      end else if (rx_legal(vectors[i]) && is_completion(vectors[i])) begin
        good.push_back(i);
      end
    end
    if (bad.size() == 0 || good.size() == 0) begin
      fail("no one-segment malformed or good completion among the vectors");
      return;
    end

    if (position % SEGS != 0) begin
      add_tlp(good[0], position);
      position++;
    end
    for (int b = 0; b < FLOOD_BEATS; b++) begin
      for (int s = 0; s < SEGS; s++) begin
        if (b % 4 == 3 && s == 1) begin
          add_tlp(good[b%good.size()], position);
        end else begin
          add_tlp(bad[(b+s)%bad.size()], position);
        end
        position++;
      end
    end

    gap_percent       = 0;
    ready_percent     = 100;
    log_ready_percent = 33;
    repeat (2) @(posedge clk);
    flooding = 1'b1;
    floods   = raised.sum();
    start    = cycle;
    while (segments.size() != 0 && cycle - start < 4 * FLOOD_BEATS) begin
      @(posedge clk);
    end
    flooding = 1'b0;
    if (segments.size() != 0) begin
      fail($sformatf("flood stalled with %0d segments left", segments.size()));
    end
    if (cycle - start > FLOOD_BEATS + 50) begin
      fail($sformatf("flood of %0d beats took %0d cycles", FLOOD_BEATS, cycle - start));
    end
    if (refused != 0) begin
      fail($sformatf("rx_ready low in %0d cycles of the flood", refused));
    end
    log_ready_percent = 100;
    repeat (200) @(posedge clk);
    foreach (want_cpl[i]) begin
      fail($sformatf("%s completion not seen in the flood", vectors[tlps[want_cpl[i]].vector].label
           ));
    end
    foreach (want_event[i]) begin
      fail($sformatf("%s not logged in the flood", vectors[tlps[want_event[i]].vector].label));
    end
    $display("flood: %0d beats in %0d cycles, %0d events", FLOOD_BEATS, cycle - start,
             raised.sum() - floods);
    check_logger(1'b1);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string path;
    string reason;
    int    count;
    int    position;
    int    legal;
    int    start;

    cycle             = 0;
    fails             = 0;
    seen_req          = 0;
    seen_cpl          = 0;
    seen_event        = 0;
    straddled         = 0;
    starts_in         = '{0, 0};
    gap_percent       = 15;
    ready_percent     = 75;
    log_ready_percent = 60;
    flooding          = 1'b0;
    refused           = 0;
    raised            = '{default: 0};
    sent              = '{default: 0};
    first_seen        = '{default: 0};
    regs.req_valid    = 1'b0;
    rst_n             = 1'b0;

    func.link_up      = 1'b0;
    func.quiesce      = '0;
    for (int f = 0; f < NF; f++) begin
      func.bme[f]       = 1'b1;
      func.mps[f]       = 3'd5;
      func.mrrs[f]      = 3'd5;
      func.msix_en[f]   = 1'b0;
      func.msix_mask[f] = 1'b0;
      func.rid[f]       = 16'(16'h0100 + f);
    end
    hreq.np_ready = 1'b1;

    if (!$value$plusargs("vectors=%s", path)) begin
      path = DEFAULT_PATH;
    end
    count = read_vectors(path, vectors, reason);
    if (count <= 0) begin
      $display("EBL_TEST_FAIL %s", (count < 0) ? reason : $sformatf("no vector in %s", path));
      $error("no vectors");
      $finish;
    end

    // Two passes, the second moved by one segment, so every vector starts
    // once in each segment. An odd number of segments in the first pass
    // already moves the second.
    position = 0;
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1 && position % SEGS == 0) begin
        add_tlp(0, position);
        position += (payload_dws(
            vectors[0]
        ) + SEG_DW - 1) / SEG_DW + (payload_dws(
            vectors[0]
        ) == 0);
      end
      foreach (vectors[i]) begin
        add_tlp(i, position);
        position += (payload_dws(
            vectors[i]
        ) == 0) ? 1 : (payload_dws(
            vectors[i]
        ) + SEG_DW - 1) / SEG_DW;
      end
    end
    legal = 0;
    foreach (vectors[i]) begin
      legal += rx_legal(vectors[i]);
    end
    $display("%0d vectors from %s, %0d legal, %0d TLPs in %0d segments", count, path, legal,
             tlps.size(), segments.size());

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    func.link_up = 1'b1;

    start = cycle;
    while ((segments.size() != 0 || want_req.size() != 0 || want_cpl.size() != 0
            || want_event.size() != 0) && cycle - start < WATCHDOG_CYCLES - DRAIN_CYCLES) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    if (segments.size() != 0) begin
      fail($sformatf(
           "stream stalled with %0d segments left, ready %0d, np_ready %0d",
           segments.size(),
           ctl.ready,
           ctl.np_ready
           ));
    end

    foreach (want_req[i]) begin
      fail($sformatf("%s request not seen", vectors[tlps[want_req[i]].vector].label));
    end
    foreach (want_cpl[i]) begin
      fail($sformatf("%s completion not seen", vectors[tlps[want_cpl[i]].vector].label));
    end
    foreach (want_event[i]) begin
      fail($sformatf("%s dropped without ERR_MALFORMED", vectors[tlps[want_event[i]].vector].label
           ));
    end
    foreach (poisoned[i]) begin
      fail($sformatf("%s neither sent nor logged", vectors[tlps[poisoned[i]].vector].label));
    end
    if (starts_in[0] == 0 || starts_in[1] == 0 || straddled == 0) begin
      fail("placement did not reach both segments and a straddle");
    end
    log_ready_percent = 100;
    repeat (50) @(posedge clk);
    check_logger(1'b0);

    run_flood(position);

    $display("requests %0d, completions %0d, malformed events %0d", seen_req, seen_cpl, seen_event);
    $display("poisoned writes forwarded %0d, logged %0d", poisoned_forwarded, poisoned_logged);
    $display("starts in segment 0 %0d, segment 1 %0d, straddling TLPs %0d", starts_in[0],
             starts_in[1], straddled);
    if (fails == 0) begin
      $display("EBL_TEST_PASS");
    end else begin
      $display("EBL_TEST_FAIL %0d failures", fails);
    end
    $finish;
  end

endmodule
