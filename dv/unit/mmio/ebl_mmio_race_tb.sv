// ============================================================================
// ebl_mmio_race_tb.sv : MMIO sources that meet at a shared stage
// ============================================================================

module ebl_mmio_race_tb;
  import ebl_pkg::*;

  localparam int NF = 33;
  localparam int HDR_TAG = DW_W + 8;
  localparam int FUNC_READ = 1;
  localparam int FUNC_POST = 2;
  localparam int GAPS = 16;
  localparam int SETTLE = 40;

  // register offsets of the reads
  localparam int OFFSET_BUS = int'(REG_PASID_BASE_LO);
  localparam int OFFSET_LOCAL = int'(REG_FUNC_ID);
  localparam int OFFSET_UNNAMED = 'h008;

  `include "ebl_mmio_harness.svh"

  // ==========================================================================
  // Register units and GPU side
  // ==========================================================================

  // Every register unit answers one cycle after a request.
  `define EBL_REG_DEV(bus)                                      \
    assign bus.req_ready = 1'b1;                                \
    always @(posedge clk) begin                                 \
      bus.rsp_valid <= rst_n && bus.req_valid;                  \
      bus.rsp_rdata <= 32'h0;                                   \
      bus.rsp_err   <= 1'b0;                                    \
    end

  `EBL_REG_DEV(reg_err)
  `EBL_REG_DEV(reg_dma)
  `EBL_REG_DEV(reg_walk)
  `EBL_REG_DEV(reg_inval)
  `EBL_REG_DEV(reg_tx)
  `EBL_REG_DEV(reg_msix)

  // Only doorbells are forwarded. Each write is answered two cycles after
  // its address.
  localparam int DB_ADDR = 'h10000;
  localparam int DOORBELLS = 16;

  int          aw_ids[$];
  int          aw_due[$];
  int          aw_addr[$];
  int          aw_func[$];
  logic [63:0] w_data[$];
  int          forwarded[NF][DOORBELLS];
  int          forward_value[NF][DOORBELLS];

  assign axi.awready = rst_n;
  assign axi.wready  = rst_n;
  assign axi.arready = rst_n;

  initial begin
    axi.rvalid = 1'b0;
    axi.rid    = '0;
    axi.rdata  = '0;
    axi.rresp  = '0;
    axi.rlast  = 1'b1;
  end

  always @(posedge clk) begin
    axi.bvalid <= 1'b0;
    axi.bresp  <= '0;
    if (rst_n && axi.awvalid && axi.awready) begin
      aw_ids.push_back(int'(axi.awid));
      aw_due.push_back(cycle + 2);
      aw_addr.push_back(int'(axi.awaddr));
      aw_func.push_back(int'(axi.awid) >> 1);
    end
    if (rst_n && axi.wvalid && axi.wready) w_data.push_back(axi.wdata);
    if (aw_ids.size() > 0 && aw_due[0] <= cycle) begin
      void'(aw_due.pop_front());
      axi.bvalid <= 1'b1;
      axi.bid    <= MM_ID_W'(aw_ids.pop_front());
    end
  end

  // Address and data of each forward, paired in order
  always @(negedge clk) begin
    while (aw_addr.size() > 0 && w_data.size() > 0) begin
      int          addr;
      int          f;
      int          index;
      logic [63:0] data;
      addr  = aw_addr.pop_front();
      f     = aw_func.pop_front();
      data  = w_data.pop_front();
      index = (addr - DB_ADDR) / 4;
      if (addr < DB_ADDR || index >= DOORBELLS || f >= NF) begin
        fail($sformatf("write to 0x%05h of function %0d", addr, f));
      end else begin
        forwarded[f][index]++;
        forward_value[f][index] = int'(data[32*index[0]+:32]);
      end
    end
  end

  // ==========================================================================
  // Completions and events
  // ==========================================================================

  int answers[256];
  int answer_status[256];
  int events[NF][ERR_CODES];
  int events_total = 0;

  // Under back-pressure the transmit side takes a completion every third
  // cycle.
  logic stall = 1'b0;

  assign cpl.ready = !stall || (cycle % 3 == 0);

  always @(posedge clk) begin
    if (rst_n && cpl.valid && cpl.ready) begin
      int tag;
      tag = int'(cpl.hdr.tag[7:0]);
      answers[tag]++;
      answer_status[tag] = int'(cpl.hdr.status);
    end
    if (rst_n && err.valid) begin
      events[int'(err.func)][int'(err.code)]++;
      events_total++;
    end
  end

  // The read takes the completion stage while the posted request waits at
  // the dispatch stage.
  int meetings = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.reg_rd_cpl && u_dut.held_valid && !u_dut.held_np
        && (int'(u_dut.head.func) == FUNC_POST)) begin
      meetings++;
    end
  end

  task automatic clear_counts();
    foreach (answers[t]) answers[t] = 0;
    foreach (events[f, c]) events[f][c] = 0;
    events_total = 0;
  endtask

  // ==========================================================================
  // Host requests
  // ==========================================================================

  initial begin
    hreq.valid     = 1'b0;
    hreq.kind      = HREQ_MRD;
    hreq.hdr       = '0;
    hreq.raw_hdr   = '0;
    hreq.func      = '0;
    hreq.bar       = '0;
    hreq.data      = '0;
    hreq.region    = REGION_REG;
    hreq.offset    = '0;
    hreq.seen      = '0;
    hreq.seen_func = '0;
    hreq.gone      = '0;
    hreq.gone_func = '0;
  end

  task automatic send(input ebl_hreq_kind_e kind, input ebl_region_e region, input int f,
                      input int offset, input int length, input logic [BE_W-1:0] first_be,
                      input logic poisoned, input int tag,
                      input logic data_override = 1'b0, input logic [63:0] data = '0);
    if (kind == HREQ_MRD || kind == HREQ_NP_UR) begin
      while (!hreq.np_ready) @(negedge clk);
    end
    hreq.valid                       = 1'b1;
    hreq.kind                        = kind;
    hreq.region                      = region;
    hreq.func                        = FUNC_W'(f);
    hreq.offset                      = BAR0_W'(offset);
    hreq.hdr                         = '0;
    hreq.hdr.length                  = LEN_W'(length);
    hreq.hdr.first_be                = first_be;
    hreq.hdr.last_be                 = (length > 1) ? 4'hf : 4'h0;
    hreq.hdr.ep                      = poisoned;
    hreq.raw_hdr                     = '0;
    hreq.raw_hdr[0+:LEN_W]           = LEN_W'(length);
    hreq.raw_hdr[HDR_TAG+:HDR_TAG_W] = HDR_TAG_W'(tag);
    hreq.data                        = data_override ? data : MM_DATA_W'(tag);
    @(posedge clk);
    while (!hreq.ready) @(posedge clk);
    @(negedge clk);
    hreq.valid = 1'b0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // ==========================================================================
  // Posted requests that only log an error
  // ==========================================================================

  typedef enum int {
    POST_OVERSIZE,
    POST_UNMAPPED,
    POST_MESSAGE,
    POST_POISONED,
    POST_DB_PARTIAL,
    POST_KINDS
  } post_e;

  function automatic ebl_err_code_e post_code(input post_e kind);
    case (kind)
      POST_OVERSIZE:   return ERR_CA_SENT;
      POST_UNMAPPED:   return ERR_UNMAPPED_WR;
      POST_MESSAGE:    return ERR_UR_REQUEST;
      POST_POISONED:   return ERR_POISONED_REQ;
      default:         return ERR_UNMAPPED_WR;
    endcase
  endfunction

  task automatic send_post(input post_e kind, input int tag);
    case (kind)
      // two DWs across the aligned 8-byte word
      POST_OVERSIZE:
      send(HREQ_MWR, REGION_REG, FUNC_POST, int'(REG_PASID_BASE_HI), 2, 4'hf, 1'b0, tag);
      POST_UNMAPPED:   send(HREQ_MWR, REGION_NONE, FUNC_POST, 'h6000, 1, 4'hf, 1'b0, tag);
      POST_MESSAGE:    send(HREQ_P_UR, REGION_NONE, FUNC_POST, 0, 1, 4'hf, 1'b0, tag);
      POST_POISONED:   send(HREQ_MWR, REGION_REG, FUNC_POST, OFFSET_BUS, 1, 4'hf, 1'b1, tag);
      default:         send(HREQ_MWR, REGION_DOORBELL, FUNC_POST, 'h1000, 1, 4'h3, 1'b0, tag);
    endcase
  endtask

  // ==========================================================================
  // Non-posted requests answered by the dispatcher
  // ==========================================================================

  typedef enum int {
    NP_UNSUPPORTED,
    NP_OVERSIZE,
    NP_DOORBELL,
    NP_KINDS
  } np_e;

  function automatic int np_status(input np_e kind);
    case (kind)
      NP_UNSUPPORTED: return int'(CPL_UR);
      NP_OVERSIZE:    return int'(CPL_CA);
      default:        return int'(CPL_SC);
    endcase
  endfunction

  function automatic ebl_err_code_e np_code(input np_e kind);
    case (kind)
      NP_UNSUPPORTED: return ERR_UR_REQUEST;
      NP_OVERSIZE:    return ERR_CA_SENT;
      default:        return ERR_NONE;
    endcase
  endfunction

  task automatic send_np(input np_e kind, input int tag);
    case (kind)
      NP_UNSUPPORTED: send(HREQ_NP_UR, REGION_NONE, FUNC_POST, 0, 1, 4'hf, 1'b0, tag);
      NP_OVERSIZE:
      send(HREQ_MRD, REGION_REG, FUNC_POST, int'(REG_PASID_BASE_HI), 2, 4'hf, 1'b0, tag);
      default:        send(HREQ_MRD, REGION_DOORBELL, FUNC_POST, 'h1000, 1, 4'hf, 1'b0, tag);
    endcase
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  // A register read of one function, then after a gap a posted request of
  // another function that only logs an error. Over the gaps the read's
  // completion meets the posted request at the completion stage.
  int trials = 0;
  int met = 0;
  int offsets[3] = '{OFFSET_BUS, OFFSET_LOCAL, OFFSET_UNNAMED};

  initial begin
    wait_cycles(8);
    rst_n = 1'b1;
    wait_cycles(8);

    foreach (offsets[r]) begin
      for (int p = 0; p < int'(POST_KINDS); p++) begin
        post_e kind;
        kind = post_e'(p);
        met  = meetings;
        for (int gap = 0; gap < GAPS; gap++) begin
          logic          read_error;
          int            tag;
          ebl_err_code_e code;

          read_error = offsets[r] == OFFSET_UNNAMED;
          tag        = trials % 256;
          code       = post_code(kind);
          clear_counts();

          send(HREQ_MRD, REGION_REG, FUNC_READ, offsets[r], 1, 4'hf, 1'b0, tag);
          wait_cycles(gap);
          send_post(kind, 255 - tag);
          wait_cycles(SETTLE);

          if (answers[tag] != 1) begin
            fail($sformatf("read at 0x%03h, %s, gap %0d: %0d completions", offsets[r],
                           kind.name(), gap, answers[tag]));
          end else if (answer_status[tag] != int'(read_error ? CPL_UR : CPL_SC)) begin
            fail($sformatf("read at 0x%03h, %s, gap %0d: completion status %0d", offsets[r],
                           kind.name(), gap, answer_status[tag]));
          end
          if (events[FUNC_POST][code] != 1) begin
            fail($sformatf("read at 0x%03h, %s, gap %0d: %0d events of code %0d", offsets[r],
                           kind.name(), gap, events[FUNC_POST][code], code));
          end
          if (events[FUNC_READ][ERR_UR_REQUEST] != int'(read_error)) begin
            fail($sformatf("read at 0x%03h, %s, gap %0d: %0d UR_REQUEST events of the read",
                           offsets[r], kind.name(), gap, events[FUNC_READ][ERR_UR_REQUEST]));
          end
          if (events_total != 1 + int'(read_error)) begin
            fail($sformatf("read at 0x%03h, %s, gap %0d: %0d events", offsets[r], kind.name(),
                           gap, events_total));
          end
          trials++;
        end
        if (meetings == met) begin
          fail($sformatf("read at 0x%03h never met a posted %s request", offsets[r],
                         kind.name()));
        end
      end
    end

    $display("%0d reads with a posted error request 0 to %0d cycles behind, %0d meetings",
             trials, GAPS - 1, meetings);

    // A register read, then after a gap a non-posted request that the
    // dispatcher answers, while completions leave slowly.
    stall = 1'b1;
    foreach (offsets[r]) begin
      for (int n = 0; n < int'(NP_KINDS); n++) begin
        np_e kind;
        kind = np_e'(n);
        for (int gap = 0; gap < GAPS; gap++) begin
          logic          read_error;
          int            tag;
          ebl_err_code_e code;

          read_error = offsets[r] == OFFSET_UNNAMED;
          tag        = trials % 128;
          code       = np_code(kind);
          clear_counts();

          send(HREQ_MRD, REGION_REG, FUNC_READ, offsets[r], 1, 4'hf, 1'b0, tag);
          wait_cycles(gap);
          send_np(kind, 128 + tag);
          wait_cycles(SETTLE);

          if (answers[tag] != 1 || answer_status[tag] != int'(read_error ? CPL_UR : CPL_SC)) begin
            fail($sformatf("read at 0x%03h, %s, gap %0d: %0d completions, status %0d",
                           offsets[r], kind.name(), gap, answers[tag], answer_status[tag]));
          end
          if (answers[128+tag] != 1 || answer_status[128+tag] != np_status(kind)) begin
            fail($sformatf("%s behind a read at 0x%03h, gap %0d: %0d completions, status %0d",
                           kind.name(), offsets[r], gap, answers[128+tag],
                           answer_status[128+tag]));
          end
          if (events_total != int'(code != ERR_NONE) + int'(read_error)
              || (code != ERR_NONE && events[FUNC_POST][code] != 1)) begin
            fail($sformatf("%s behind a read at 0x%03h, gap %0d: %0d events", kind.name(),
                           offsets[r], gap, events_total));
          end
          trials++;
        end
      end
    end
    stall = 1'b0;

    // A two-DW doorbell write, then after a gap a one-DW doorbell write of
    // another function. The second DW is stored in the cycle after the
    // first, so a write right behind it must wait.
    for (int gap = 0; gap < 4; gap++) begin
      int          pair_index;
      int          single_index;
      logic [63:0] pair;
      logic [31:0] single;
      pair_index   = 4 * gap;
      single_index = 4 * gap + 2;
      pair         = {16'hd0b1, 8'(gap), 8'h01, 16'hd0b0, 8'(gap), 8'h00};
      single       = {16'hd0b2, 8'(gap), 8'h02};
      foreach (forwarded[f, i]) forwarded[f][i] = 0;

      send(HREQ_MWR, REGION_DOORBELL, FUNC_READ, 4 * pair_index, 2, 4'hf, 1'b0, 0, 1'b1, pair);
      wait_cycles(gap);
      send(HREQ_MWR, REGION_DOORBELL, FUNC_POST, 4 * single_index, 1, 4'hf, 1'b0, 0, 1'b1,
           {32'h0, single});
      wait_cycles(SETTLE);

      for (int d = 0; d < 2; d++) begin
        if (forwarded[FUNC_READ][pair_index+d] == 0
            || forward_value[FUNC_READ][pair_index+d] != pair[32*d+:32]) begin
          fail($sformatf("gap %0d: doorbell %0d of the pair forwarded %0d times, last 0x%08h",
                         gap, pair_index + d, forwarded[FUNC_READ][pair_index+d],
                         forward_value[FUNC_READ][pair_index+d]));
        end
      end
      if (forwarded[FUNC_POST][single_index] == 0
          || forward_value[FUNC_POST][single_index] != single) begin
        fail($sformatf("gap %0d: doorbell %0d of the single write forwarded %0d times, last 0x%08h",
                       gap, single_index, forwarded[FUNC_POST][single_index],
                       forward_value[FUNC_POST][single_index]));
      end
    end
    $display("%0d requests and 4 doorbell pairs in %0d cycles", trials, cycle);
    if (errors == 0) $display("EBL_TEST_PASS");
    $finish;
  end

  initial begin
    repeat (40000) @(posedge clk);
    $display("EBL_TEST_FAIL watchdog");
    $error("watchdog");
    $finish;
  end

endmodule
