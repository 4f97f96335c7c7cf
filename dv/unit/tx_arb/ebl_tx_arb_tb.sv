// ============================================================================
// ebl_tx_arb_tb.sv : credit gate and packer test of the transmit arbiter
// ============================================================================

`timescale 1ns / 1ps

module ebl_tx_arb_tb;

  import ebl_pkg::*;
  import ebl_tx_arb_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int NF = 5;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int PHASE_CYCLES = 60000;
  localparam int MAX_FAILS = 20;

  `include "ebl_tx_arb_harness.svh"

  // ==========================================================================
  // Test knobs, set by each phase
  // ==========================================================================

  int                 ready_percent;
  int                 req_gap_percent;
  int                 data_gap_percent;
  int                 return_min;
  int                 return_max;
  int                 limit_hdr        [FC_CLASSES];
  int                 limit_data       [FC_CLASSES];
  bit                 inf_hdr          [FC_CLASSES];
  bit                 inf_data         [FC_CLASSES];
  logic        [15:0] rid_of           [        NF];

  // ==========================================================================
  // Expected TLPs
  // ==========================================================================

  request_t           expected         [logic        [63:0]];
  completion_t        cpl_expected     [         $];
  int                 sent_tlps;
  int                 lost_tlps        [TX_SOURCES];
  int                 down_ends;
  int                 two_start_beats;
  int                 next_cookie;
  int                 next_tag;
  logic        [63:0] watch_addr;
  bit                 watch_started;

  // ==========================================================================
  // Sources
  // ==========================================================================

  request_t           pending          [TX_SOURCES]          [NF] [$];
  request_t           granted          [TX_SOURCES]          [ $];
  request_t           writes           [TX_SOURCES]          [ $];
  int                 line_index       [TX_SOURCES];
  int                 grants_seen      [TX_SOURCES]          [NF];
  longint             granted_bytes    [        NF];
  longint             sent_bytes       [        NF];

  for (genvar g = 0; g < TX_SOURCES; g++) begin : g_source
    always @(posedge clk) begin
      request_t r;
      if (!rst_n) begin
        granted[g].delete();
        writes[g].delete();
        line_index[g] = 0;
        srcs[g].rdy        <= '0;
        srcs[g].req_valid  <= 1'b0;
        srcs[g].data_valid <= 1'b0;
      end else begin
        // grant takes the head of that function
        if (srcs[g].gnt) begin
          if (pending[g][srcs[g].gnt_func].size() == 0) begin
            fail($sformatf("source %0d granted function %0d with nothing ready", g, srcs[g].gnt_func
                 ));
          end else begin
            r = pending[g][srcs[g].gnt_func].pop_front();
            granted[g].push_back(r);
            if (r.write) begin
              writes[g].push_back(r);
            end
            grants_seen[g][srcs[g].gnt_func]++;
            granted_bytes[srcs[g].gnt_func] += 4 * r.dws;
          end
        end

        // request handshake
        if (srcs[g].req_valid && srcs[g].req_ready) begin
          void'(granted[g].pop_front());
        end

        // payload line handshake
        if (srcs[g].data_valid && srcs[g].data_ready) begin
          if (line_index[g] + 1 == line_count(writes[g][0])) begin
            void'(writes[g].pop_front());
            line_index[g] = 0;
          end else begin
            line_index[g] = line_index[g] + 1;
          end
        end

        // outputs for the next cycle, valid held until taken
        for (int f = 0; f < NF; f++) begin
          srcs[g].rdy[f] <= pending[g][f].size() != 0;
        end
        if (granted[g].size() != 0 && (srcs[g].req_valid && !srcs[g].req_ready || $urandom_range(
                99
            ) >= req_gap_percent)) begin
          r = granted[g][0];
          srcs[g].req_valid    <= 1'b1;
          srcs[g].req_write    <= r.write;
          srcs[g].req_func     <= FUNC_W'(r.func);
          srcs[g].req_addr     <= r.addr;
          srcs[g].req_len      <= LEN_W'(r.dws);
          srcs[g].req_first_be <= r.first_be;
          srcs[g].req_last_be  <= r.last_be;
          srcs[g].req_tag      <= r.tag;
          srcs[g].req_ns       <= r.ns;
          srcs[g].req_cookie   <= r.cookie;
        end else begin
          srcs[g].req_valid <= 1'b0;
        end
        if (writes[g].size() != 0 && (srcs[g].data_valid && !srcs[g].data_ready || $urandom_range(
                99
            ) >= data_gap_percent)) begin
          srcs[g].data_valid <= 1'b1;
          srcs[g].data       <= line_data(writes[g][0], line_index[g]);
          srcs[g].data_last  <= line_index[g] + 1 == line_count(writes[g][0]);
        end else begin
          srcs[g].data_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // MMIO completions
  // ==========================================================================

  completion_t cpl_pending[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl.valid <= 1'b0;
    end else begin
      if (cpl.valid && cpl.ready) begin
        void'(cpl_pending.pop_front());
      end
      if (cpl_pending.size() != 0 && (cpl.valid && !cpl.ready || $urandom_range(99) < 50)) begin
        cpl.valid    <= 1'b1;
        cpl.hdr      <= cpl_pending[0].hdr;
        cpl.has_data <= cpl_pending[0].has_data;
        cpl.data     <= cpl_pending[0].data;
      end else begin
        cpl.valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Controller: credits, reassembly and checks
  // ==========================================================================

  typedef struct {
    int due;
    int cls;
    int hdr;
    int data;
  } credit_return_t;

  int                     allocated_hdr [FC_CLASSES];
  int                     allocated_data[FC_CLASSES];
  int                     consumed_hdr  [FC_CLASSES];
  int                     consumed_data [FC_CLASSES];
  int                     in_use_data   [FC_CLASSES];
  int                     in_use_hdr    [FC_CLASSES];
  int                     peak_data     [FC_CLASSES];
  int                     peak_hdr      [FC_CLASSES];
  credit_return_t         returns       [         $];

  logic                   rx_open;
  logic           [127:0] rx_hdr;
  logic           [ 31:0] rx_payload    [         $];

  always_comb begin
    for (int c = 0; c < FC_CLASSES; c++) begin
      fc.hdr_limit[c]  = FC_HDR_W'(allocated_hdr[c]);
      fc.data_limit[c] = FC_DATA_W'(allocated_data[c]);
      fc.hdr_inf[c]    = inf_hdr[c];
      fc.data_inf[c]   = inf_data[c];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl.ready <= 1'b0;
    end else begin
      ctl.ready <= $urandom_range(99) < ready_percent;
    end
  end

  // expected owner of a header, for the done and tag checks
  function automatic int owner_of(input logic [127:0] hdr);
    logic [63:0] addr;
    if (hdr[28:24] == 5'b01010) begin
      return -1;
    end
    addr = hdr[29] ? {hdr[95:64], hdr[127:98], 2'b00} : {32'h0, hdr[95:66], 2'b00};
    if (!expected.exists(addr)) begin
      return -2;
    end
    return expected[addr].source;
  endfunction

  task automatic header_arrives(input int seg, input logic [127:0] hdr);
    int                 cls;
    int                 owner;
    logic        [63:0] addr;
    request_t           r;
    completion_t        c;

    // credits, checked the way the controller checks them
    cls = header_class(hdr);
    consumed_hdr[cls]  = consumed_hdr[cls] + 1;
    consumed_data[cls] = consumed_data[cls] + data_credits(hdr);
    in_use_hdr[cls]    = in_use_hdr[cls] + 1;
    in_use_data[cls]   = in_use_data[cls] + data_credits(hdr);
    if (in_use_hdr[cls] > peak_hdr[cls]) begin
      peak_hdr[cls] = in_use_hdr[cls];
    end
    if (in_use_data[cls] > peak_data[cls]) begin
      peak_data[cls] = in_use_data[cls];
    end
    if (!inf_hdr[cls] && !credit_fits(allocated_hdr[cls], consumed_hdr[cls], FC_HDR_W)) begin
      fail($sformatf("class %0d header credit exceeded", cls));
    end
    if (!inf_data[cls] && !credit_fits(allocated_data[cls], consumed_data[cls], FC_DATA_W)) begin
      fail($sformatf("class %0d data credit exceeded", cls));
    end
    returns.push_back('{cycle + $urandom_range(return_max, return_min), cls, 1, data_credits(hdr)});

    // header against the reference
    owner = owner_of(hdr);
    if (owner == -1) begin
      if (cpl_expected.size() == 0) begin
        fail("unexpected completion");
      end else begin
        c = cpl_expected[0];
        if (hdr[95:0] != completion_header(c) [95:0]) begin
          fail($sformatf("completion header %h, expected %h", hdr[95:0], completion_header(c) [95:0]
               ));
        end
      end
    end else if (owner == -2) begin
      fail($sformatf("TLP with unknown header %h", hdr));
    end else begin
      addr = hdr[29] ? {hdr[95:64], hdr[127:98], 2'b00} : {32'h0, hdr[95:66], 2'b00};
      r = expected[addr];
      sent_bytes[r.func] += charged_bytes(r);
      if ((hdr[29] ? hdr : {32'h0, hdr[95:0]}) != request_header(r, rid_of[r.func])) begin
        fail($sformatf("request header %h, expected %h", hdr, request_header(r, rid_of[r.func])));
      end
      if (!srcs_done(owner, seg) || srcs_done_cookie(owner, seg) != r.cookie) begin
        fail($sformatf("no done for source %0d cookie %h in segment %0d", owner, r.cookie, seg));
      end
      if (!r.write && (!tag_issue.valid[seg] || tag_issue.tag[seg] != r.tag)) begin
        fail($sformatf("no tag issue for tag %0d", r.tag));
      end
    end
  endtask

  task automatic tlp_ends();
    int                 dws;
    logic        [63:0] addr;
    request_t           r;
    completion_t        c;
    dws = rx_hdr[30] ? header_dws(rx_hdr) : 0;
    if (rx_payload.size() != dws) begin
      fail($sformatf("payload of %0d DWs, header says %0d", rx_payload.size(), dws));
    end else if (rx_hdr[28:24] == 5'b01010) begin
      c = cpl_expected.pop_front();
      for (int i = 0; i < dws; i++) begin
        if (rx_payload[i] != c.data[32*i+:32]) begin
          fail($sformatf("completion DW %0d is %h, expected %h", i, rx_payload[i], c.data[32*i+:32]
               ));
        end
      end
    end else begin
      addr = rx_hdr[29] ? {rx_hdr[95:64], rx_hdr[127:98], 2'b00} : {32'h0, rx_hdr[95:66], 2'b00};
      if (expected.exists(addr)) begin
        r = expected[addr];
        for (int i = 0; i < dws; i++) begin
          if (rx_payload[i] != mem_dw(addr + 64'(4 * i))) begin
            fail($sformatf(
                 "write to %h DW %0d is %h, expected %h",
                 addr,
                 i,
                 rx_payload[i],
                 mem_dw(
                     addr + 64'(4 * i)
                 )
                 ));
            break;
          end
        end
        expected.delete(addr);
      end
    end
    sent_tlps++;
  endtask

  // A dropped write ends with a done marked lost. A dropped read ends on the
  // tag manager's port alone, and its source sees no done.
  function automatic void forget_lost(input logic [63:0] addr);
    if (func.link_up && link_up && !func.quiesce[expected[addr].func]) begin
      fail("TLP dropped while the link is up and its function is not in reset");
    end
    lost_tlps[expected[addr].source]++;
    expected.delete(addr);
  endfunction

  function automatic void write_lost(input int source, input int seg);
    bit found;
    found = 1'b0;
    foreach (expected[a]) begin
      if (!found && expected[a].source == source && expected[a].cookie == srcs_done_cookie(
              source, seg
          )) begin
        found = 1'b1;
        if (!expected[a].write) begin
          fail($sformatf("source %0d saw a done for its dropped read", source));
        end
        forget_lost(a);
      end
    end
    if (!found) begin
      fail($sformatf("source %0d dropped an unknown TLP", source));
    end
  endfunction

  function automatic void read_lost(input int seg);
    bit found;
    found = 1'b0;
    foreach (expected[a]) begin
      if (!found && !expected[a].write && expected[a].tag == tag_issue.tag[seg]) begin
        found = 1'b1;
        forget_lost(a);
      end
    end
    if (!found) begin
      fail($sformatf("tag drop of %0d without a dropped read", tag_issue.tag[seg]));
    end
  endfunction

  function automatic logic srcs_done(input int source, input int seg);
    logic [TX_SOURCES-1:0][SEGS-1:0] done;
    done = {srcs[5].done, srcs[4].done, srcs[3].done, srcs[2].done, srcs[1].done, srcs[0].done};
    return done[source][seg];
  endfunction

  function automatic logic [15:0] srcs_done_cookie(input int source, input int seg);
    logic [TX_SOURCES-1:0][SEGS-1:0][15:0] cookie;
    cookie = {
      srcs[5].done_cookie,
      srcs[4].done_cookie,
      srcs[3].done_cookie,
      srcs[2].done_cookie,
      srcs[1].done_cookie,
      srcs[0].done_cookie
    };
    return cookie[source][seg];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_open = 1'b0;
      rx_payload.delete();
      returns.delete();
    end else begin
      // credits come back from the link partner
      for (int i = returns.size() - 1; i >= 0; i--) begin
        if (returns[i].due <= cycle) begin
          allocated_hdr[returns[i].cls]  = allocated_hdr[returns[i].cls] + returns[i].hdr;
          allocated_data[returns[i].cls] = allocated_data[returns[i].cls] + returns[i].data;
          in_use_hdr[returns[i].cls]     = in_use_hdr[returns[i].cls] - returns[i].hdr;
          in_use_data[returns[i].cls]    = in_use_data[returns[i].cls] - returns[i].data;
          returns.delete(i);
        end
      end

      // every done and tag pulse belongs to a header in this beat, or to a
      // TLP dropped at a link down
      for (int g = 0; g < TX_SOURCES; g++) begin
        for (int s = 0; s < SEGS; s++) begin
          if (srcs_done(g, s) && srcs[0].done_lost[s]) begin
            write_lost(g, s);
          end else if (srcs_done(g, s)) begin
            if (!(ctl.valid && ctl.ready && ctl.sop[s])) begin
              fail($sformatf("done for source %0d without a header", g));
            end
          end
        end
      end
      for (int s = 0; s < SEGS; s++) begin
        if (tag_issue.valid[s] && !(ctl.valid && ctl.ready && ctl.sop[s] && !ctl.hdr[s][30])) begin
          fail("tag issue without a read header");
        end
        if (tag_issue.drop[s]) begin
          read_lost(s);
        end
      end

      // nothing starts and nothing is granted while the link is down
      if (ctl.valid && ctl.ready && ctl.sop != '0 && !link_up) begin
        fail("TLP started while link_up is low");
      end
      if ({srcs[5].gnt, srcs[4].gnt, srcs[3].gnt, srcs[2].gnt, srcs[1].gnt, srcs[0].gnt} != '0 &&
          !func.link_up) begin
        fail("grant while the link is down");
      end
      if (ctl.valid && ctl.ready && ctl.eop != '0 && !link_up) begin
        down_ends++;
      end

      if (ctl.valid && ctl.ready) begin
        if (ctl.sop == 2'b11) begin
          two_start_beats++;
        end
        for (int s = 0; s < SEGS; s++) begin
          if (ctl.sop[s]) begin
            if (rx_open) begin
              fail($sformatf("start in segment %0d inside a TLP", s));
            end
            rx_open = 1'b1;
            rx_hdr  = ctl.hdr[s];
            rx_payload.delete();
            header_arrives(s, ctl.hdr[s]);
            if (!ctl.eop[s] && ctl.hdr[s][95:66] == watch_addr[31:2]) begin
              watch_started = 1'b1;
            end
          end
          if (rx_open) begin
            if (rx_hdr[30]) begin
              for (int i = 0; i <= (ctl.eop[s] ? int'(ctl.last_dw[s]) : SEG_DW - 1); i++) begin
                rx_payload.push_back(ctl.data[SEG_W*s+32*i+:32]);
              end
            end
            if (ctl.eop[s]) begin
              tlp_ends();
              rx_open = 1'b0;
            end
          end else if (ctl.eop[s]) begin
            fail($sformatf("end in segment %0d outside a TLP", s));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Link-sharing bound
  // ==========================================================================

  // Every function with a weight of at least M that has a TLP ready, BME set
  // and no reset is followed through each stretch of such cycles. With X the
  // charged bytes sent at the controller less n times the weight, the bound
  // |B_f - n * w_f| <= 2 * w_f + 28 * M holds for every interval of the
  // stretch exactly when the highest X less the lowest stays within it.
  localparam int BOUND_WEIGHTS = 2;
  localparam int BOUND_LARGEST = 28;
  localparam int READY_HOLD = 32;
  localparam int SMALLEST_M = 512;
  localparam int DEFICIT_FLOOR = 4;
  localparam int PENDING_REFUNDS = 8;

  int     weight_of      [NF];
  int     replenishes;
  int     idle_cycles    [NF];
  bit     in_stretch     [NF];
  bit     stretch_failed [NF];
  int     stretch_weight [NF];
  int     stretch_largest[NF];
  longint x_low          [NF];
  longint x_high         [NF];
  longint worst_spread   [NF];
  longint worst_allowed  [NF];
  int     covered_cycles [NF];
  int     pass_grants    [NF];
  int     lowest_deficit [NF];
  int     highest_deficit[NF];

  function automatic int charged_bytes(input request_t r);
    return (r.source == TXS_DMA_RD || r.source == TXS_DMA_WR) ? 4 * r.dws : 64;
  endfunction

  // M is the larger of 512 bytes and the largest MPS of any function
  function automatic int largest_reservation();
    int largest;
    largest = SMALLEST_M;
    for (int f = 0; f < NF; f++) begin
      if ((128 << func.mps[f]) > largest) begin
        largest = 128 << func.mps[f];
      end
    end
    return largest;
  endfunction

  function automatic longint bound_of(input int weight, input int largest);
    return longint'(BOUND_WEIGHTS) * weight + longint'(BOUND_LARGEST) * largest;
  endfunction

  function automatic void clear_bound();
    replenishes = 0;
    for (int f = 0; f < NF; f++) begin
      weight_of[f]       = int'(DRR_WEIGHT_RESET);
      sent_bytes[f]      = 0;
      idle_cycles[f]     = READY_HOLD;
      in_stretch[f]      = 1'b0;
      worst_spread[f]    = 0;
      worst_allowed[f]   = 0;
      covered_cycles[f]  = 0;
      pass_grants[f]     = 0;
      lowest_deficit[f]  = 0;
      highest_deficit[f] = 0;
    end
  endfunction

  always @(posedge clk) begin
    int     largest;
    bit     covered;
    longint x;
    if (rst_n) begin
      largest = largest_reservation();
      if (u_dut.u_drr.replenish_q) begin
        replenishes++;
      end

      // picks out of credit on a pass, while a function in credit has work
      if (u_dut.pick_valid && !u_dut.in_credit[u_dut.pick_func] && |u_dut.u_drr.owed &&
          (u_dut.posted_pass[u_dut.pick_func] || u_dut.nonposted_pass[u_dut.pick_func])) begin
        pass_grants[u_dut.pick_func]++;
      end

      for (int f = 0; f < NF; f++) begin
        bit ready;
        ready = 1'b0;
        for (int g = 0; g < TX_SOURCES; g++) begin
          ready = ready || srcs_rdy(g, f);
        end
        idle_cycles[f] = ready ? 0 : idle_cycles[f] + 1;
        covered = idle_cycles[f] < READY_HOLD && func.link_up && func.bme[f] &&
            !func.quiesce[f] && weight_of[f] >= largest;
        x = sent_bytes[f] - longint'(replenishes) * weight_of[f];

        // the register range of the derivation: below zero two uncharged picks
        // in credit, one on a pass and one before a replenish, and above twice
        // the weight the refunds still to come
        if (weight_of[f] >= largest && !func.quiesce[f]) begin
          if (int'($signed(u_dut.deficit[f])) < lowest_deficit[f]) begin
            lowest_deficit[f] = int'($signed(u_dut.deficit[f]));
          end
          if (int'($signed(u_dut.deficit[f])) > highest_deficit[f]) begin
            highest_deficit[f] = int'($signed(u_dut.deficit[f]));
          end
          if (int'($signed(u_dut.deficit[f])) >= 2 * weight_of[f] + PENDING_REFUNDS * largest) begin
            fail($sformatf(
                 "function %0d deficit %0d not below %0d",
                 f,
                 int'($signed(
                     u_dut.deficit[f]
                 )),
                 2 * weight_of[f] + PENDING_REFUNDS * largest
                 ));
          end
          if (int'($signed(u_dut.deficit[f])) < -DEFICIT_FLOOR * largest) begin
            fail($sformatf(
                 "function %0d deficit %0d below %0d",
                 f,
                 int'($signed(
                     u_dut.deficit[f]
                 )),
                 -DEFICIT_FLOOR * largest
                 ));
          end
        end

        // a new stretch when the conditions begin or the weight or M change
        if (in_stretch[f] && (!covered || stretch_weight[f] != weight_of[f] ||
                              stretch_largest[f] != largest)) begin
          in_stretch[f] = 1'b0;
        end
        if (covered && !in_stretch[f]) begin
          in_stretch[f]      = 1'b1;
          stretch_failed[f]  = 1'b0;
          stretch_weight[f]  = weight_of[f];
          stretch_largest[f] = largest;
          x_low[f]           = x;
          x_high[f]          = x;
        end
        if (in_stretch[f]) begin
          covered_cycles[f]++;
          if (x < x_low[f]) begin
            x_low[f] = x;
          end
          if (x > x_high[f]) begin
            x_high[f] = x;
          end
          if (x_high[f] - x_low[f] > worst_spread[f]) begin
            worst_spread[f]  = x_high[f] - x_low[f];
            worst_allowed[f] = bound_of(weight_of[f], largest);
          end
          if (x_high[f] - x_low[f] > bound_of(weight_of[f], largest) && !stretch_failed[f]) begin
            stretch_failed[f] = 1'b1;
            fail($sformatf(
                 "function %0d of weight %0d: |B_f - n * w_f| reached %0d, bound %0d",
                 f,
                 weight_of[f],
                 x_high[f] - x_low[f],
                 bound_of(
                     weight_of[f], largest
                 )
                 ));
          end
        end
      end
    end
  end

  function automatic logic srcs_rdy(input int source, input int f);
    logic [TX_SOURCES-1:0][NF-1:0] rdy;
    rdy = {srcs[5].rdy, srcs[4].rdy, srcs[3].rdy, srcs[2].rdy, srcs[1].rdy, srcs[0].rdy};
    return rdy[source][f];
  endfunction

  // A phase that relies on the bound must have followed the function long enough.
  task automatic require_followed(input int f, input int min_cycles);
    if (covered_cycles[f] < min_cycles) begin
      fail($sformatf(
           "function %0d was followed for %0d cycles, the phase needs %0d",
           f,
           covered_cycles[f],
           min_cycles
           ));
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic void add_request(input int source, input int func_index, input bit write,
                                      input logic [63:0] addr, input int dws);
    request_t r;
    r.source   = source;
    r.func     = func_index;
    r.write    = write;
    r.addr     = addr;
    r.dws      = dws;
    r.first_be = 4'hF;
    r.last_be  = (dws == 1) ? 4'h0 : 4'hF;
    r.tag      = write ? 10'h0 : 10'(next_tag);
    r.ns       = $urandom_range(1);
    r.cookie   = 16'(next_cookie);
    next_tag++;
    next_cookie++;
    if (expected.exists(addr)) begin
      fail("test bench reused an address");
    end
    expected[addr] = r;
    pending[source][func_index].push_back(r);
  endfunction

  function automatic void add_completion(input bit has_data, input int dws);
    completion_t c;
    c.hdr            = '0;
    c.hdr.completer  = 16'h0100;
    c.hdr.status     = has_data ? CPL_SC : CPL_UR;
    c.hdr.byte_count = has_data ? BC_W'(4 * dws) : BC_W'(0);
    c.hdr.requester  = 16'(16'h0010 + $urandom_range(255));
    c.hdr.tag        = 10'($urandom_range(1023));
    c.hdr.lower_addr = 7'(4 * $urandom_range(31));
    c.hdr.length     = has_data ? LEN_W'(dws) : '0;
    c.hdr.tc         = 3'($urandom_range(7));
    c.hdr.attr       = 3'($urandom_range(7));
    c.has_data       = has_data;
    c.data           = {$urandom(), $urandom()};
    cpl_pending.push_back(c);
    cpl_expected.push_back(c);
  endfunction

  // ==========================================================================
  // Phases
  // ==========================================================================

  logic [63:0] next_addr;

  function automatic logic [63:0] fresh_addr(input bit high, input int offset_dw);
    logic [63:0] addr;
    // high addresses alternate between bit 32 alone and the top bits
    if (high) begin
      addr = next_addr[13] ? 64'hFFFF_FF00_0000_0000 : 64'h0000_0001_0000_0000;
    end else begin
      addr = 64'h0000_0000_4000_0000;
    end
    addr      = addr + next_addr + 64'(4 * offset_dw);
    next_addr = next_addr + 64'h2000;
    return addr;
  endfunction

  task automatic start_phase(input string name, input int mps_code);
    $display("phase %s", name);
    rst_n = 1'b0;
    for (int s = 0; s < TX_SOURCES; s++) begin
      for (int f = 0; f < NF; f++) begin
        pending[s][f].delete();
        grants_seen[s][f] = 0;
      end
    end
    for (int f = 0; f < NF; f++) begin
      granted_bytes[f] = 0;
    end
    clear_bound();
    expected.delete();
    cpl_pending.delete();
    cpl_expected.delete();
    for (int c = 0; c < FC_CLASSES; c++) begin
      allocated_hdr[c]  = limit_hdr[c];
      allocated_data[c] = limit_data[c];
      consumed_hdr[c]   = 0;
      consumed_data[c]  = 0;
      in_use_hdr[c]     = 0;
      in_use_data[c]    = 0;
      peak_hdr[c]       = 0;
      peak_data[c]      = 0;
    end
    sent_tlps       = 0;
    two_start_beats = 0;
    down_ends       = 0;
    watch_addr      = '1;
    watch_started   = 1'b0;
    for (int s = 0; s < TX_SOURCES; s++) begin
      lost_tlps[s] = 0;
    end
    link_up      = 1'b0;
    func.quiesce = '0;
    for (int f = 0; f < NF; f++) begin
      func.bme[f]  = 1'b1;
      func.mps[f]  = 3'(mps_code);
      func.mrrs[f] = 3'd2;
      rid_of[f]    = 16'(16'h0300 + f);
      func.rid[f]  = rid_of[f];
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    link_up = 1'b1;
  endtask

  task automatic finish_phase(input string name);
    int start;
    bit idle;
    start = cycle;
    do begin
      @(posedge clk);
      idle = expected.size() == 0 && cpl_expected.size() == 0 && !rx_open;
    end while (!idle && cycle - start < PHASE_CYCLES);
    $display(
        "  %0d TLPs in %0d cycles, %0d beats with two starts, peak credits in use %0d/%0d %0d/%0d %0d/%0d",
        sent_tlps, cycle - start, two_start_beats, peak_hdr[0], peak_data[0], peak_hdr[1],
        peak_data[1], peak_hdr[2], peak_data[2]);
    for (int f = 0; f < NF; f++) begin
      if (covered_cycles[f] != 0) begin
        $display(
            "  function %0d: |B_f - n * w_f| spread %0d of %0d, %0d cycles followed, deficit %0d to %0d",
            f, worst_spread[f], worst_allowed[f], covered_cycles[f], lowest_deficit[f],
            highest_deficit[f]);
      end
    end
    if (!idle) begin
      fail($sformatf(
           "phase %s stalled with %0d requests and %0d completions left",
           name,
           expected.size(),
           cpl_expected.size()
           ));
    end
    repeat (20) @(posedge clk);
  endtask

  // Posted data credits for one maximum TLP only, as a root port with MPS
  // 256 bytes may advertise: writes must still go, one at a time.
  task automatic phase_one_posted();
    limit_hdr  = '{8, 8, 8};
    limit_data = '{16, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("one posted TLP of data credit", 1);
    for (int i = 0; i < 12; i++) begin
      add_request(TXS_DMA_WR, i % NF, 1'b1, fresh_addr(i % 3 == 0, 0), 64);
      add_request(TXS_INV_WR, (i + 1) % NF, 1'b1, fresh_addr(1'b0, 0), 64);
    end
    for (int i = 0; i < 4; i++) begin
      add_request(TXS_MSIX, i % NF, 1'b1, fresh_addr(1'b0, 0), 1);
    end
    finish_phase("one posted TLP of data credit");
    if (peak_data[FC_POSTED] != 16) begin
      fail($sformatf("posted data in use peaked at %0d, expected 16", peak_data[FC_POSTED]));
    end
  endtask

  // A single posted header credit.
  task automatic phase_one_posted_header();
    limit_hdr  = '{1, 8, 8};
    limit_data = '{64, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("one posted header credit", 1);
    for (int i = 0; i < 8; i++) begin
      add_request(TXS_DMA_WR, i % NF, 1'b1, fresh_addr(1'b0, 0), 16);
      add_request(TXS_MSIX, (i + 1) % NF, 1'b1, fresh_addr(1'b0, 0), 1);
      add_request(TXS_INV_WR, (i + 2) % NF, 1'b1, fresh_addr(1'b1, 0), 4);
    end
    finish_phase("one posted header credit");
    if (peak_hdr[FC_POSTED] != 1) begin
      fail($sformatf("posted headers in use peaked at %0d, expected 1", peak_hdr[FC_POSTED]));
    end
  endtask

  // Data credits for one and a half maximum TLPs.
  task automatic phase_between_posted();
    limit_hdr  = '{8, 8, 8};
    limit_data = '{24, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("one and a half posted TLPs of data credit", 1);
    for (int i = 0; i < 12; i++) begin
      add_request(TXS_DMA_WR, i % NF, 1'b1, fresh_addr(1'b0, 0), 64);
      add_request(TXS_INV_WR, (i + 1) % NF, 1'b1, fresh_addr(1'b0, 0), 64);
      add_request(TXS_MSIX, (i + 2) % NF, 1'b1, fresh_addr(1'b0, 0), 1);
    end
    finish_phase("one and a half posted TLPs of data credit");
  endtask

  // A single non-posted header credit: reads go one at a time.
  task automatic phase_one_nonposted();
    limit_hdr  = '{8, 1, 8};
    limit_data = '{256, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("one non-posted header credit", 1);
    for (int i = 0; i < 12; i++) begin
      add_request(TXS_DMA_RD, i % NF, 1'b0, fresh_addr(i % 2 == 0, 0), 128);
      add_request(TXS_WALK, (i + 2) % NF, 1'b0, fresh_addr(1'b0, 0), 16);
      add_request(TXS_RING, (i + 3) % NF, 1'b0, fresh_addr(1'b1, 0), 4);
    end
    finish_phase("one non-posted header credit");
    if (peak_hdr[FC_NONPOSTED] != 1) begin
      fail($sformatf("non-posted headers in use peaked at %0d, expected 1", peak_hdr[FC_NONPOSTED]
           ));
    end
  endtask

  // Room for exactly two maximum TLPs: both may be in flight, never a third.
  task automatic phase_two_posted();
    limit_hdr  = '{16, 8, 8};
    limit_data = '{32, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("two posted TLPs of data credit", 1);
    return_min = 30;
    return_max = 40;
    for (int i = 0; i < 16; i++) begin
      add_request(TXS_DMA_WR, i % NF, 1'b1, fresh_addr(1'b0, 0), 64);
      add_request(TXS_INV_WR, (i + 1) % NF, 1'b1, fresh_addr(1'b0, 0), 64);
    end
    finish_phase("two posted TLPs of data credit");
    if (peak_data[FC_POSTED] != 32) begin
      fail($sformatf("posted data in use peaked at %0d, expected 32", peak_data[FC_POSTED]));
    end
  endtask

  // Completions with one header and one data credit.
  task automatic phase_one_completion();
    limit_hdr  = '{8, 8, 1};
    limit_data = '{64, 0, 1};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("one completion credit", 0);
    for (int i = 0; i < 10; i++) begin
      add_completion(i % 3 != 0, 1 + i % 2);
      add_request(TXS_DMA_RD, i % NF, 1'b0, fresh_addr(1'b0, 0), 32);
    end
    finish_phase("one completion credit");
    if (peak_hdr[FC_COMPLETION] != 1) begin
      fail($sformatf("completion headers in use peaked at %0d, expected 1", peak_hdr[FC_COMPLETION]
           ));
    end
  endtask

  // Infinite credits with zero limits.
  task automatic phase_infinite();
    limit_hdr  = '{0, 0, 0};
    limit_data = '{0, 0, 0};
    inf_hdr    = '{1, 1, 1};
    inf_data   = '{1, 1, 1};
    start_phase("infinite credits", 2);
    for (int i = 0; i < 20; i++) begin
      add_request(TXS_DMA_WR, i % NF, 1'b1, fresh_addr(i % 2 == 1, i % 32), 1 + (i * 37) % 128);
      add_request(TXS_DMA_RD, (i + 1) % NF, 1'b0, fresh_addr(1'b0, 0), 128);
      add_completion(1'b1, 1);
    end
    finish_phase("infinite credits");
  endtask

  // Mixed traffic near small limits, with backpressure and offsets.
  task automatic phase_mixed();
    int kind;
    limit_hdr  = '{4, 3, 2};
    limit_data = '{40, 0, 2};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("mixed traffic at small limits", 1);
    return_min = 2;
    return_max = 40;
    for (int i = 0; i < 300; i++) begin
      kind = $urandom_range(9);
      case (kind)
        0, 1, 2:
        add_request(TXS_DMA_WR, $urandom_range(NF - 1), 1'b1, fresh_addr(
                    $urandom_range(1), $urandom_range(31)), 1 + $urandom_range(63));
        3, 4:
        add_request(TXS_DMA_RD, $urandom_range(NF - 1), 1'b0, fresh_addr(
                    $urandom_range(1), $urandom_range(31)), 1 + $urandom_range(127));
        5: add_request(TXS_WALK, $urandom_range(NF - 1), 1'b0, fresh_addr(1'b0, 0), 16);
        6: add_request(TXS_RING, $urandom_range(NF - 1), 1'b0, fresh_addr(1'b1, 0), 4);
        7: add_request(TXS_INV_WR, $urandom_range(NF - 1), 1'b1, fresh_addr(1'b0, 0), 4);
        8: add_request(TXS_MSIX, $urandom_range(NF - 1), 1'b1, fresh_addr(1'b1, 0), 1);
        default: add_completion($urandom_range(1), 1 + $urandom_range(1));
      endcase
    end
    finish_phase("mixed traffic at small limits");
  endtask

  // Large credits and no backpressure: two TLPs start in one beat.
  task automatic phase_full_rate();
    limit_hdr  = '{64, 64, 64};
    limit_data = '{1024, 0, 64};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("full rate", 1);
    ready_percent    = 100;
    req_gap_percent  = 0;
    data_gap_percent = 0;
    for (int i = 0; i < 40; i++) begin
      add_request(TXS_DMA_RD, i % NF, 1'b0, fresh_addr(1'b0, 0), 128);
      add_request(TXS_DMA_WR, i % NF, 1'b1, fresh_addr(1'b0, 0), 64);
      add_completion(1'b1, 2);
    end
    finish_phase("full rate");
    if (two_start_beats == 0) begin
      fail("no beat carried two TLP starts");
    end
  endtask

  // BME clear holds a function back until it is set.
  task automatic phase_bme();
    limit_hdr  = '{16, 16, 8};
    limit_data = '{256, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("bus master enable", 1);
    func.bme[2] = 1'b0;
    for (int i = 0; i < 10; i++) begin
      add_request(TXS_DMA_RD, 2, 1'b0, fresh_addr(1'b0, 0), 16);
      add_request(TXS_DMA_RD, 1, 1'b0, fresh_addr(1'b0, 0), 16);
    end
    repeat (400) @(posedge clk);
    if (grants_seen[TXS_DMA_RD][2] != 0) begin
      fail("function with BME clear was granted");
    end
    if (grants_seen[TXS_DMA_RD][1] != 10) begin
      fail("function with BME set was held back");
    end
    func.bme[2] = 1'b1;
    finish_phase("bus master enable");
  endtask

  // Function reset: no grant while quiesced, acknowledge once drained.
  task automatic phase_function_reset();
    int granted_before;
    limit_hdr  = '{16, 16, 8};
    limit_data = '{256, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("function reset", 1);
    for (int i = 0; i < 30; i++) begin
      add_request(TXS_DMA_WR, 3, 1'b1, fresh_addr(1'b0, 0), 32);
      add_request(TXS_DMA_RD, 1, 1'b0, fresh_addr(1'b0, 0), 32);
    end
    repeat (10) @(posedge clk);
    func.quiesce[3] = 1'b1;
    @(posedge clk);
    granted_before = grants_seen[TXS_DMA_WR][3];
    repeat (200) @(posedge clk);
    if (grants_seen[TXS_DMA_WR][3] != granted_before) begin
      fail("quiesced function was granted");
    end
    if (!flr_ack[3]) begin
      fail("no reset acknowledge for a drained function");
    end
    if (flr_ack[1]) begin
      fail("reset acknowledge for a function not in reset");
    end
    func.quiesce[3] = 1'b0;
    @(posedge clk);
    if (flr_ack[3]) begin
      fail("reset acknowledge held after quiesce fell");
    end
    finish_phase("function reset");
  endtask

  // Three functions of weights 1, 2 and 4 keep 512-byte writes ready and
  // add 512-byte reads at a lower rate, behind a link that takes a beat in
  // four cycles, or behind posted credits for two writes that come back
  // slowly, and with gaps before each write is ready. Each must get 95% of
  // its weight's share of the granted bytes.
  task automatic phase_fairness(input string name, input int link_percent, input int posted_data,
                                input int credit_delay, input int write_gap);
    localparam int FAIR_FUNCS = 3;
    localparam int FAIR_WARMUP = 3000;
    localparam int FAIR_WINDOW = 30000;
    localparam real FAIR_PCT = 95.0;
    int            weights    [FAIR_FUNCS];
    int            weight_sum;
    longint        start_bytes[FAIR_FUNCS];
    longint        moved      [FAIR_FUNCS];
    longint        moved_sum;
    logic   [31:0] rdata;
    logic          err;

    limit_hdr  = '{64, 64, 8};
    limit_data = '{posted_data, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase(name, 2);
    ready_percent    = link_percent;
    req_gap_percent  = 0;
    data_gap_percent = 0;
    return_min       = credit_delay;
    return_max       = credit_delay + 20;
    weights          = '{512, 1024, 2048};
    weight_sum       = 0;
    for (int i = 0; i < FAIR_FUNCS; i++) begin
      reg_access(1'b1, 0, int'(REG_DRR_WEIGHT) + 4 * (i + 1), 32'(weights[i]), rdata, err);
      weight_sum += weights[i];
    end

    for (int c = 0; c < FAIR_WARMUP + FAIR_WINDOW; c++) begin
      if (c == FAIR_WARMUP) begin
        for (int i = 0; i < FAIR_FUNCS; i++) begin
          start_bytes[i] = granted_bytes[i+1];
        end
      end
      for (int i = 0; i < FAIR_FUNCS; i++) begin
        if (pending[TXS_DMA_WR][i+1].size() == 0 && $urandom_range(write_gap) == 0) begin
          add_request(TXS_DMA_WR, i + 1, 1'b1, fresh_addr(1'b0, 0), 128);
        end
        if (pending[TXS_DMA_RD][i+1].size() < 2 && $urandom_range(39) == 0) begin
          add_request(TXS_DMA_RD, i + 1, 1'b0, fresh_addr(1'b0, 0), 128);
        end
      end
      @(posedge clk);
    end

    moved_sum = 0;
    for (int i = 0; i < FAIR_FUNCS; i++) begin
      moved[i] = granted_bytes[i+1] - start_bytes[i];
      moved_sum += moved[i];
    end
    for (int i = 0; i < FAIR_FUNCS; i++) begin
      real share;
      real due;
      share = 100.0 * moved[i] / moved_sum;
      due   = 100.0 * weights[i] / weight_sum;
      $display("  function %0d of weight %0d: %.1f%% of the bytes, its weight gives %.1f%%", i + 1,
               weights[i], share, due);
      if (share < due * FAIR_PCT / 100.0) begin
        fail($sformatf(
             "function %0d of weight %0d got %.1f%% of the bytes, its weight gives %.1f%%",
             i + 1,
             weights[i],
             share,
             due
             ));
      end
    end
    for (int i = 0; i < FAIR_FUNCS; i++) begin
      require_followed(i + 1, FAIR_WINDOW / 2);
    end
    finish_phase(name);
  endtask

  // A function of the smallest weight reads alone for long, then shares the
  // link with another. Its debt must stay bounded, so it is served again
  // soon after the other arrives.
  task automatic phase_lone_debt();
    localparam int LONE_READS = 800;
    localparam int SHARED_READS = 100;
    localparam int SHARED_CYCLES = 300;
    int          first_before;
    int          second_before;
    int          first_moved;
    int          second_moved;
    logic [31:0] rdata;
    logic        err;

    limit_hdr  = '{8, 0, 8};
    limit_data = '{64, 0, 8};
    inf_hdr    = '{0, 1, 0};
    inf_data   = '{0, 1, 0};
    start_phase("debt of a function served alone", 2);
    ready_percent   = 100;
    req_gap_percent = 0;
    reg_access(1'b1, 0, int'(REG_DRR_WEIGHT) + 4, 32'd64, rdata, err);
    reg_access(1'b1, 0, int'(REG_DRR_WEIGHT) + 8, 32'd64, rdata, err);
    for (int i = 0; i < LONE_READS; i++) begin
      add_request(TXS_DMA_RD, 1, 1'b0, fresh_addr(1'b0, 0), 128);
    end
    while (pending[TXS_DMA_RD][1].size() != 0) begin
      @(posedge clk);
    end

    first_before  = grants_seen[TXS_DMA_RD][1];
    second_before = grants_seen[TXS_DMA_RD][2];
    for (int i = 0; i < SHARED_READS; i++) begin
      add_request(TXS_DMA_RD, 1, 1'b0, fresh_addr(1'b0, 0), 128);
      add_request(TXS_DMA_RD, 2, 1'b0, fresh_addr(1'b0, 0), 128);
    end
    repeat (SHARED_CYCLES) @(posedge clk);
    first_moved  = grants_seen[TXS_DMA_RD][1] - first_before;
    second_moved = grants_seen[TXS_DMA_RD][2] - second_before;
    $display("  after the lone run: %0d and %0d reads of equal weights", first_moved, second_moved);
    if (2 * first_moved < second_moved) begin
      fail($sformatf(
           "function served alone got %0d reads beside %0d of an equal weight",
           first_moved,
           second_moved
           ));
    end
    finish_phase("debt of a function served alone");
  endtask

  // Posted data credits for one 512-byte write while other functions of
  // MPS 128 send small writes and reads. The function of MPS 512 must get
  // its share within the link-sharing bound, counted in replenishes. At the
  // smallest weight it still does, but waits thousands of cycles per write.
  task automatic phase_single_maximum(input string name, input int write_gap,
                                      input int large_weight);
    localparam int SINGLE_WARMUP = 2000;
    localparam int SINGLE_WINDOW = 40000;
    localparam int SINGLE_LARGEST = 512;
    localparam int SINGLE_ROUNDS = 2;
    int            weights       [NF];
    longint        start_bytes   [NF];
    longint        moved;
    int            rounds;
    int            worst_gap;
    int            last_grant;
    int            large_grants;
    int            rounds_waited;
    int            worst_rounds;
    logic   [31:0] rdata;
    logic          err;

    limit_hdr  = '{18, 64, 8};
    limit_data = '{32, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase(name, 0);
    func.mps[1]      = 3'd2;
    ready_percent    = 100;
    req_gap_percent  = 0;
    data_gap_percent = 0;
    return_min       = 20;
    return_max       = 40;
    weights          = '{512, large_weight, 512, 1024, 2048};
    for (int f = 1; f < NF; f++) begin
      reg_access(1'b1, 0, int'(REG_DRR_WEIGHT) + 4 * f, 32'(weights[f]), rdata, err);
    end

    rounds        = 0;
    worst_gap     = 0;
    last_grant    = cycle;
    large_grants  = 0;
    rounds_waited = 0;
    worst_rounds  = 0;
    for (int c = 0; c < SINGLE_WARMUP + SINGLE_WINDOW; c++) begin
      if (c == SINGLE_WARMUP) begin
        for (int f = 0; f < NF; f++) begin
          start_bytes[f] = granted_bytes[f];
        end
        rounds        = 0;
        worst_gap     = 0;
        last_grant    = cycle;
        rounds_waited = 0;
        worst_rounds  = 0;
      end
      if (pending[TXS_DMA_WR][1].size() == 0) begin
        add_request(TXS_DMA_WR, 1, 1'b1, fresh_addr(1'b0, 0), SINGLE_LARGEST / 4);
      end
      if (pending[TXS_DMA_RD][1].size() < 2) begin
        add_request(TXS_DMA_RD, 1, 1'b0, fresh_addr(1'b0, 0), 32);
      end
      for (int f = 2; f < NF; f++) begin
        if (pending[TXS_DMA_WR][f].size() < 2 && $urandom_range(write_gap) == 0) begin
          add_request(TXS_DMA_WR, f, 1'b1, fresh_addr(1'b0, $urandom_range(15)), 1 + $urandom_range(
                      15));
        end
        if (pending[TXS_DMA_RD][f].size() < 2 && $urandom_range(15) == 0) begin
          add_request(TXS_DMA_RD, f, 1'b0, fresh_addr(1'b0, 0), 16);
        end
      end
      @(posedge clk);
      if (u_dut.u_drr.replenish_q) begin
        rounds++;
        rounds_waited++;
        if (rounds_waited > worst_rounds) begin
          worst_rounds = rounds_waited;
        end
      end
      if (srcs[TXS_DMA_WR].gnt && srcs[TXS_DMA_WR].gnt_func == FUNC_W'(1)) begin
        large_grants++;
        last_grant    = cycle;
        rounds_waited = 0;
      end else if (cycle - last_grant > worst_gap) begin
        worst_gap = cycle - last_grant;
      end
    end

    $display("  %0d replenishes, %0d writes of %0d bytes, longest wait %0d cycles or %0d rounds",
             rounds, large_grants, SINGLE_LARGEST, worst_gap, worst_rounds);
    if (large_weight >= SINGLE_LARGEST && worst_rounds > SINGLE_ROUNDS) begin
      fail($sformatf("write of %0d bytes waited %0d rounds", SINGLE_LARGEST, worst_rounds));
    end
    for (int f = 1; f < NF; f++) begin
      moved = granted_bytes[f] - start_bytes[f];
      $display("  function %0d of weight %0d: %0d bytes, rounds give %0d, %0d picks on a pass", f,
               weights[f], moved, longint'(rounds) * weights[f], pass_grants[f]);
    end

    // the pass must have been used, and the bound held for every function it covers
    if (pass_grants[1] == 0) begin
      fail("function 1 was never picked out of credit on a pass");
    end
    for (int f = 1; f < NF; f++) begin
      if (weights[f] >= SINGLE_LARGEST) begin
        require_followed(f, SINGLE_WINDOW / 2);
      end
    end
    finish_phase(name);
  endtask

  // Functions of MPS 4 KB, so M is 4 KB, send 4-byte and 4 KB writes and
  // 4-byte reads behind a slow link. The small TLPs leave refunds of almost M
  // waiting in the grant order, and the third function stops for longer than
  // the hold now and then, so its top-up is capped at twice its weight.
  task automatic phase_large_reservations();
    localparam int LARGE_WINDOW = 30000;
    localparam int LARGE_DWS = 1024;
    localparam int BURST_CYCLES = 2000;
    localparam int PAUSE_CYCLES = 300;
    int          weights[NF];
    logic [31:0] rdata;
    logic        err;

    limit_hdr  = '{64, 64, 8};
    limit_data = '{1024, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("largest reservation of 4 KB", 5);
    ready_percent    = 30;
    req_gap_percent  = 0;
    data_gap_percent = 0;
    return_min       = 10;
    return_max       = 40;
    weights          = '{512, 4096, 8192, 16384, 512};
    for (int f = 1; f < 4; f++) begin
      reg_access(1'b1, 0, int'(REG_DRR_WEIGHT) + 4 * f, 32'(weights[f]), rdata, err);
    end

    for (int c = 0; c < LARGE_WINDOW; c++) begin
      for (int f = 1; f < 4; f++) begin
        if (f == 3 && c % (BURST_CYCLES + PAUSE_CYCLES) >= BURST_CYCLES) begin
          continue;
        end
        if (pending[TXS_DMA_WR][f].size() < 2) begin
          add_request(TXS_DMA_WR, f, 1'b1, fresh_addr(1'b0, 0), $urandom_range(3
                      ) == 0 ? LARGE_DWS : 1);
        end
        if (pending[TXS_DMA_RD][f].size() < 2) begin
          add_request(TXS_DMA_RD, f, 1'b0, fresh_addr(1'b0, 0), 1);
        end
      end
      @(posedge clk);
    end
    for (int f = 1; f < 3; f++) begin
      require_followed(f, LARGE_WINDOW / 2);
    end
    finish_phase("largest reservation of 4 KB");
  endtask

  // ==========================================================================
  // Register bus
  // ==========================================================================

  task automatic reg_access(input bit write, input int func_index, input int addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output logic err);
    regs.req_valid <= 1'b1;
    regs.req_write <= write;
    regs.req_func  <= FUNC_W'(func_index);
    regs.req_addr  <= REG_ADDR_W'(addr);
    regs.req_wdata <= wdata;
    regs.req_be    <= 4'hF;
    do @(posedge clk); while (!regs.req_ready);
    regs.req_valid <= 1'b0;
    do @(posedge clk); while (!regs.rsp_valid);
    rdata = regs.rsp_rdata;
    err   = regs.rsp_err;

    // weights as the specification clamps them, for the bound
    if (write && func_index == 0 && addr >= int'(REG_DRR_WEIGHT) &&
        addr < int'(REG_DRR_WEIGHT) + 4 * NF) begin
      weight_of[(addr-int'(REG_DRR_WEIGHT))/4] = (wdata[15:0] < 16'd64) ? 64 : int'(wdata[15:0]);
    end
  endtask

  task automatic phase_registers();
    logic [31:0] rdata;
    logic        err;
    $display("phase weight registers");
    reg_access(1'b0, 0, int'(REG_DRR_WEIGHT) + 4, '0, rdata, err);
    if (err || rdata != 32'(DRR_WEIGHT_RESET)) begin
      fail($sformatf("weight 1 reads %h after reset", rdata));
    end
    reg_access(1'b1, 0, int'(REG_DRR_WEIGHT) + 8, 32'hABCD_1234, rdata, err);
    reg_access(1'b0, 0, int'(REG_DRR_WEIGHT) + 8, '0, rdata, err);
    if (err || rdata != 32'h0000_1234) begin
      fail($sformatf("weight 2 reads %h after a write", rdata));
    end
    reg_access(1'b0, 0, int'(REG_DRR_WEIGHT) + 4 * NF, '0, rdata, err);
    if (!err) begin
      fail("weight of a function beyond the build answered");
    end
    reg_access(1'b0, 1, int'(REG_DRR_WEIGHT), '0, rdata, err);
    if (!err) begin
      fail("weight register answered a VF");
    end
  endtask

  // Link down as the function manager presents it: every function quiesced
  // from the cycle the registered link_up falls, until the arbiter has ended
  // all of its TLPs. The controller loads the limits of the new link.
  task automatic link_down_reset(input int new_hdr[FC_CLASSES], input int new_data[FC_CLASSES]);
    int start;
    link_up = 1'b0;
    @(posedge clk);
    @(posedge clk);
    func.quiesce = '1;
    for (int c = 0; c < FC_CLASSES; c++) begin
      allocated_hdr[c]  = new_hdr[c];
      allocated_data[c] = new_data[c];
      consumed_hdr[c]   = 0;
      consumed_data[c]  = 0;
      in_use_hdr[c]     = 0;
      in_use_data[c]    = 0;
    end
    returns.delete();
    start = cycle;
    while ((flr_ack != '1 || cpl_pending.size() != 0) && cycle - start < 2000) begin
      @(posedge clk);
    end
    if (flr_ack != '1) begin
      fail($sformatf("functions %b did not acknowledge the link-down reset", ~flr_ack));
    end
    if (cpl_pending.size() != 0) begin
      fail("completions not taken while the link is down");
    end
    @(posedge clk);
    func.quiesce = '0;

    // completions ready before the link went down are never sent
    cpl_expected.delete();
    repeat (20) @(posedge clk);
  endtask

  // A TLP of every source is granted and waits for the controller when the
  // link goes down. Each is dropped, and the requests that were ready before
  // the link came up are granted from its first cycle, within the limits of
  // the new link.
  task automatic phase_link_down_prepared();
    int total;
    limit_hdr  = '{16, 16, 8};
    limit_data = '{256, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("link down with TLPs of every source prepared", 1);
    ready_percent = 0;
    for (int s = 0; s < TX_SOURCES; s++) begin
      for (int i = 0; i < 2; i++) begin
        case (s)
          TXS_DMA_RD: add_request(s, (s + i) % NF, 1'b0, fresh_addr(i == 1, 0), 32);
          TXS_DMA_WR: add_request(s, (s + i) % NF, 1'b1, fresh_addr(i == 1, 5), 40);
          TXS_WALK:   add_request(s, (s + i) % NF, 1'b0, fresh_addr(1'b0, 0), 2);
          TXS_RING:   add_request(s, (s + i) % NF, 1'b0, fresh_addr(1'b1, 0), 4);
          TXS_INV_WR: add_request(s, (s + i) % NF, 1'b1, fresh_addr(1'b0, 0), 4);
          default:    add_request(s, (s + i) % NF, 1'b1, fresh_addr(1'b1, 0), 1);
        endcase
      end
    end
    add_completion(1'b1, 1);
    add_completion(1'b0, 0);
    repeat (300) @(posedge clk);
    link_down_reset('{4, 3, 2}, '{40, 0, 2});
    total = 0;
    for (int s = 0; s < TX_SOURCES; s++) begin
      total += lost_tlps[s];
      if (lost_tlps[s] == 0) begin
        fail($sformatf("no TLP of source %0d was dropped at the link down", s));
      end
    end
    $display("  %0d TLPs dropped at the link down, %0d left to send", total, expected.size());

    // ready before the link comes up, so the first grant can follow at once
    for (int i = 0; i < 4; i++) begin
      add_request(TXS_DMA_WR, i % NF, 1'b1, fresh_addr(1'b0, 0), 32);
      add_request(TXS_DMA_RD, (i + 2) % NF, 1'b0, fresh_addr(1'b1, 0), 64);
      add_request(TXS_MSIX, (i + 1) % NF, 1'b1, fresh_addr(1'b1, 0), 1);
    end
    ready_percent = 80;
    repeat (3) @(posedge clk);
    link_up = 1'b1;
    repeat (2) @(posedge clk);
    add_completion(1'b1, 2);
    finish_phase("link down with TLPs of every source prepared");
    if (peak_hdr[FC_NONPOSTED] > 3 || peak_data[FC_POSTED] > 40) begin
      fail("the limits of the new link were exceeded");
    end
  endtask

  // The link goes down right after the first beat of a two-beat write is
  // taken. The write is finished while link_up is low, the TLPs behind it
  // are dropped, and nothing starts until the link is up again.
  task automatic phase_link_down_mid_tlp();
    logic [63:0] addr;
    limit_hdr  = '{32, 32, 8};
    limit_data = '{1024, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("link down inside a TLP", 2);
    ready_percent    = 100;
    req_gap_percent  = 0;
    data_gap_percent = 0;
    addr = fresh_addr(1'b0, 0);
    add_request(TXS_DMA_WR, 1, 1'b1, addr, 48);
    watch_addr = addr;
    for (int i = 0; i < 8; i++) begin
      add_request(TXS_DMA_RD, i % NF, 1'b0, fresh_addr(1'b0, 0), 16);
      add_request(TXS_DMA_WR, (i + 2) % NF, 1'b1, fresh_addr(1'b0, 0), 48);
    end
    while (!watch_started) begin
      @(posedge clk);
    end
    link_up       = 1'b0;
    ready_percent = 30;
    repeat (10) @(posedge clk);
    if (expected.exists(addr)) begin
      fail("write cut by the link down was not finished");
    end
    if (down_ends == 0) begin
      fail("no TLP ended while link_up was low");
    end
    $display("  %0d TLPs ended while link_up was low", down_ends);
    link_down_reset('{32, 32, 8}, '{1024, 0, 8});
    link_up = 1'b1;
    finish_phase("link down inside a TLP");
    req_gap_percent  = 30;
    data_gap_percent = 20;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    cycle            = 0;
    fails            = 0;
    next_cookie      = 1;
    next_tag         = 1;
    next_addr        = '0;
    rst_n            = 1'b0;
    regs.req_valid   = 1'b0;
    regs.req_write   = 1'b0;
    regs.req_func    = '0;
    regs.req_addr    = '0;
    regs.req_wdata   = '0;
    regs.req_be      = '0;
    ready_percent    = 80;
    req_gap_percent  = 30;
    data_gap_percent = 20;
    return_min       = 3;
    return_max       = 25;
    limit_hdr        = '{8, 8, 8};
    limit_data       = '{64, 0, 8};
    inf_hdr          = '{0, 0, 0};
    inf_data         = '{0, 1, 0};

    phase_one_posted();
    phase_one_posted_header();
    phase_between_posted();
    phase_one_nonposted();
    phase_two_posted();
    return_min = 3;
    return_max = 25;
    phase_one_completion();
    phase_infinite();
    phase_mixed();
    phase_bme();
    phase_function_reset();
    phase_full_rate();
    phase_registers();
    phase_fairness("fairness behind the link", 25, 1024, 3, 0);
    phase_fairness("fairness behind posted credits", 100, 64, 30, 0);
    phase_fairness("fairness with gaps between writes", 100, 64, 30, 7);
    phase_lone_debt();
    phase_single_maximum("one maximum posted TLP beside small writes", 0, 512);
    phase_single_maximum("one maximum posted TLP beside sparse small writes", 3, 512);
    phase_single_maximum("one maximum posted TLP at the smallest weight", 0, 64);
    phase_large_reservations();
    ready_percent = 80;
    phase_link_down_prepared();
    phase_link_down_mid_tlp();

    if (fails == 0) begin
      $display("EBL_TEST_PASS");
    end else begin
      $display("EBL_TEST_FAIL %0d failures", fails);
    end
    $finish;
  end

endmodule
