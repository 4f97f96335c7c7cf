// ============================================================================
// ebl_mmio.sv : MMIO target, register bus and completions
// ============================================================================

module ebl_mmio
  import ebl_pkg::*;
#(
    parameter int NF      = 33,
    parameter int NUM_VFS = 32
) (
    input  logic                        clk,
    input  logic                        rst_n,
           ebl_func_if.unit             func,
    output logic               [NF-1:0] flr_ack,
           ebl_hreq_if.dst              hreq,
           ebl_axi_mmio_if.mst          axi,
           ebl_tx_cpl_if.src            cpl,
           ebl_reg_if.host              reg_err,
           ebl_reg_if.host              reg_dma,
           ebl_reg_if.host              reg_walk,
           ebl_reg_if.host              reg_inval,
           ebl_reg_if.host              reg_tx,
           ebl_reg_if.host              reg_msix,
           ebl_err_ev_if.src            err
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int QUEUE_DEPTH = 16;
  localparam int QCOUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int NP_DEPTH = 16;
  localparam int NP_COUNT_W = $clog2(NP_DEPTH + 1);
  // Non-posted requests that can still arrive after np_ready falls: those
  // the parser holds (at most 9) and the function manager's register.
  localparam int NP_UPSTREAM = 10;
  localparam int SEQ_W = QCOUNT_W + 1;
  localparam int WR_OUT_W = 6;
  localparam int BUS_SLOTS = 1 << $bits(ebl_reg_unit_e);
  localparam logic [FUNC_W:0] FUNC_LIMIT = (FUNC_W + 1)'(NF);
  localparam int FIDX_W = (NF > 1) ? $clog2(NF) : 1;

  // header DW0 and DW1 fields, DW i in bits [32*i +: 32]
  localparam int HDR_T9 = 23;
  localparam int HDR_TC = 20;
  localparam int HDR_T8 = 19;
  localparam int HDR_IDO = 18;
  localparam int HDR_RO = 13;
  localparam int HDR_NS = 12;
  localparam int HDR_TAG = 32 + 8;
  localparam int HDR_REQ = 32 + 16;

  // local registers
  localparam int ID_FUNC = 0;
  localparam int ID_NUM_VFS = 8;
  localparam int ID_VERSION = 16;

  typedef struct packed {
    ebl_hreq_kind_e       kind;
    ebl_region_e          region;
    logic [FUNC_W-1:0]    func;
    logic [BAR0_W-1:0]    offset;
    logic                 two_dw;
    logic                 oversize;
    logic                 poisoned;
    logic [3:0]           first_be;
    logic [3:0]           last_be;
    logic [HDR_W-1:0]     raw;
    logic [MM_DATA_W-1:0] data;
  } entry_t;

  // a non-posted request waits for the posted requests that came before it
  typedef struct packed {
    logic [SEQ_W-1:0] posted_seq;
    entry_t           entry;
  } np_entry_t;


  // ==========================================================================
  // Byte count and lower address
  // ==========================================================================

  function automatic logic [1:0] low_byte(input logic [3:0] be);
    logic [1:0] index;
    index = 2'd0;
    for (int b = 3; b >= 0; b--) begin
      if (be[b]) begin
        index = 2'(b);
      end
    end
    return index;
  endfunction

  function automatic logic [1:0] high_byte(input logic [3:0] be);
    logic [1:0] index;
    index = 2'd0;
    for (int b = 0; b < 4; b++) begin
      if (be[b]) begin
        index = 2'(b);
      end
    end
    return index;
  endfunction

  // bytes of a memory read, a length of zero meaning 1,024 DWs
  function automatic logic [BC_W-1:0] read_bytes(
      input logic [LEN_W-1:0] length, input logic [3:0] first_be, input logic [3:0] last_be);
    logic [BC_W:0] bytes;
    if (length == LEN_W'(1)) begin
      bytes = (first_be == 4'h0) ? (BC_W + 1)'(1) : (BC_W + 1)'(high_byte(first_be)) -
          (BC_W + 1)'(low_byte(first_be)) + 1'b1;
    end else begin
      bytes = {1'b0, length, 2'b00};
      if (length == '0) begin
        bytes = (BC_W + 1)'(4096);
      end
      bytes = bytes - (BC_W + 1)'(low_byte(first_be)) - (BC_W + 1)'(2'd3 - high_byte(last_be));
    end
    return BC_W'(bytes);
  endfunction

  // ==========================================================================
  // Request queue
  // ==========================================================================

  logic                       run;
  logic                       head_from_np;
  logic                       head_valid;
  logic                       queue_pop;
  entry_t                     in_entry;
  entry_t                     head;
  logic                       in_np;

  // posted queue
  logic                       posted_full;
  logic                       posted_empty;
  logic                       posted_push;
  logic                       posted_pop;
  logic      [  QCOUNT_W-1:0] posted_count;
  entry_t                     posted_head;
  logic      [     SEQ_W-1:0] posted_pushed;
  logic      [     SEQ_W-1:0] posted_popped;

  // non-posted queue
  logic                       np_full;
  logic                       np_empty;
  logic                       np_push;
  logic                       np_pop;
  logic      [NP_COUNT_W-1:0] np_count;
  np_entry_t                  np_head;
  logic                       np_turn;
  logic                       pick_np;
  logic                       serving_np_q;
  int                         np_next;

  assign in_np   = (hreq.kind == HREQ_MRD) || (hreq.kind == HREQ_NP_UR);
  assign np_next = int'(np_count) + int'(np_push) - int'(np_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run           <= 1'b0;
      hreq.np_ready <= 1'b0;
    end else begin
      run           <= 1'b1;
      hreq.np_ready <= run && ((NP_DEPTH - np_next) > NP_UPSTREAM);
    end
  end

  assign hreq.ready  = run && (in_np ? !np_full : !posted_full);
  assign posted_push = hreq.valid && hreq.ready && !in_np;
  assign np_push     = hreq.valid && hreq.ready && in_np;

  always_comb begin
    in_entry = '0;
    in_entry.kind = hreq.kind;
    in_entry.region = hreq.region;
    in_entry.func = hreq.func;
    in_entry.offset = hreq.offset;
    in_entry.two_dw = hreq.hdr.length == LEN_W'(2);
    in_entry.oversize = !((hreq.hdr.length == LEN_W'(1))
                          || ((hreq.hdr.length == LEN_W'(2)) && !hreq.offset[2]));
    in_entry.poisoned = hreq.hdr.ep;
    in_entry.first_be = hreq.hdr.first_be;
    in_entry.last_be = hreq.hdr.last_be;
    in_entry.raw = hreq.raw_hdr;
    in_entry.data = hreq.data;
  end

  ebl_sync_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_posted (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (posted_push),
      .push_data(in_entry),
      .full     (posted_full),
      .pop      (posted_pop),
      .pop_data (posted_head),
      .empty    (posted_empty),
      .count    (posted_count)
  );

  ebl_sync_fifo #(
      .WIDTH($bits(np_entry_t)),
      .DEPTH(NP_DEPTH)
  ) u_nonposted (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (np_push),
      .push_data({posted_pushed, in_entry}),
      .full     (np_full),
      .pop      (np_pop),
      .pop_data (np_head),
      .empty    (np_empty),
      .count    (np_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      posted_pushed <= '0;
      posted_popped <= '0;
    end else begin
      posted_pushed <= posted_pushed + SEQ_W'(posted_push);
      posted_popped <= posted_popped + SEQ_W'(posted_pop);
    end
  end

  logic unused_posted_count;
  assign unused_posted_count = ^posted_count;

  // live entries per function, for the reset acknowledge
  localparam int QLIVE_W = $clog2(QUEUE_DEPTH + NP_DEPTH + 1);

  logic [NF-1:0][QLIVE_W-1:0] queued_live;
  logic                       live_add;
  logic                       live_sub;
  logic                       live_same;

  assign live_add  = (posted_push || np_push) && (hreq.region != REGION_NONE);
  assign live_sub  = queue_pop && (head.region != REGION_NONE);
  assign live_same = hreq.func == head.func;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_live <= '0;
    end else begin
      for (int f = 0; f < NF; f++) begin
        if (live_add && (hreq.func == FUNC_W'(f)) && !(live_sub && live_same)) begin
          queued_live[f] <= queued_live[f] + 1'b1;
        end else if (live_sub && (head.func == FUNC_W'(f)) && !(live_add && live_same)) begin
          queued_live[f] <= queued_live[f] - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Head fields
  // ==========================================================================

  logic [FUNC_W-1:0] head_view;
  logic              head_quiesced;
  logic              head_read;
  logic              head_np;
  logic              head_be_zero;

  assign head_view = head.func;
  assign head_quiesced  = ({1'b0, head_view} < FUNC_LIMIT) ? func.quiesce[head_view[FIDX_W-1:0]] : 1'b0;
  assign head_read = head.kind == HREQ_MRD;
  assign head_np = (head.kind == HREQ_MRD) || (head.kind == HREQ_NP_UR);
  assign head_be_zero = (head.first_be == 4'h0) && (!head.two_dw || (head.last_be == 4'h0));

  // doorbells take whole DWs only
  logic head_db_ok;
  assign head_db_ok = ((head.first_be == 4'h0) || (head.first_be == 4'hF))
                      && (!head.two_dw || (head.last_be == 4'h0) || (head.last_be == 4'hF));

  // ==========================================================================
  // Dispatcher
  // ==========================================================================

  typedef enum logic [2:0] {
    ST_HEAD,
    ST_DB,
    ST_REG,
    ST_REG_REQ,
    ST_REG_RSP,
    ST_REG_DONE
  } state_e;

  // window reads, handed to their function's own queue
  logic                                           win_push;
  logic            [        NF-1:0]               win_refuse;
  logic            [        NF-1:0]               win_hold;
  logic            [        NF-1:0]               win_live;
  logic                                           win_busy;
  logic                                           win_out_valid;
  logic                                           win_take;
  logic                                           win_load;
  logic            [    FUNC_W-1:0]               win_out_func;
  logic            [     HDR_W-1:0]               win_out_raw;
  logic            [    BAR0_W-1:0]               win_out_offset;
  logic                                           win_out_two_dw;
  logic            [           3:0]               win_out_first_be;
  logic            [           3:0]               win_out_last_be;
  logic            [ MM_DATA_W-1:0]               win_out_data;
  logic                                           win_out_failed;
  logic                                           win_out_quiesced;
  logic                                           head_held;
  logic                                           head_refused;

  state_e                                         state;
  logic                                           go_reg;
  logic                                           go_db;
  logic                                           capture_local;
  logic                                           capture_bus;
  logic                                           part;
  logic                                           access_err;
  logic            [           1:0][        31:0] read_data;

  // completion and error stages
  logic                                           cpl_free;
  logic                                           cpl_load;
  ebl_cpl_status_e                                cpl_status;
  logic                                           cpl_data;
  logic                                           err_load;
  ebl_err_code_e                                  err_code;

  // AXI write and doorbell hand-off
  logic                                           win_write;
  logic                                           win_write_taken;
  logic                                           db_store;
  logic            [      DB_W-1:0]               db_index;
  logic            [          31:0]               db_value;
  logic            [        NF-1:0]               live_any;
  logic            [        NF-1:0]               writes_open;
  logic            [        NF-1:0][WR_OUT_W-1:0] wr_out;

  // register access of the current DW
  logic            [REG_ADDR_W-1:0]               part_addr;
  logic            [           3:0]               part_be;
  logic            [          31:0]               part_wdata;
  ebl_reg_unit_e                                  part_owner;
  logic            [ BUS_SLOTS-1:0]               bus_ready;
  logic            [ BUS_SLOTS-1:0]               bus_rsp;
  logic            [ BUS_SLOTS-1:0][        31:0] bus_rdata;
  logic            [ BUS_SLOTS-1:0]               bus_err;
  logic            [ BUS_SLOTS-1:0]               req_valid_q;
  ebl_reg_unit_e                                  req_owner_q;
  logic            [          31:0]               local_data;
  logic                                           local_err;
  logic            [          31:0]               win_timeout;
  logic                                           win_timeout_write;
  logic            [WIN_PERIOD_W-1:0]             win_tick_last;
  logic            [          31:0]               global_status;

  // Posted requests pass a non-posted one that has to wait, so a stalled
  // read never holds writes back. Non-posted requests keep their order and
  // never pass an older posted request.
  assign np_turn = !np_empty && (np_head.posted_seq == posted_popped);
  assign pick_np = np_turn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serving_np_q <= 1'b0;
    end else if (state == ST_HEAD) begin
      serving_np_q <= pick_np;
    end
  end

  assign head_from_np = (state == ST_HEAD) ? pick_np : serving_np_q;
  assign head         = head_from_np ? np_head.entry : posted_head;
  assign head_valid   = head_from_np || !posted_empty;
  assign posted_pop   = queue_pop && !head_from_np;
  assign np_pop       = queue_pop && head_from_np;

  assign part_addr    = head.offset[REG_ADDR_W-1:0] + REG_ADDR_W'({part, 2'b00});
  assign part_be      = part ? head.last_be : head.first_be;
  assign part_wdata   = head.data[32*part+:32];
  assign part_owner   = reg_owner(part_addr, head.func == '0);

  // local registers
  always_comb begin
    local_data = '0;
    local_err  = 1'b0;
    if (part_addr == REG_FUNC_ID) begin
      local_data[ID_FUNC+:FUNC_W]    = head.func;
      local_data[ID_NUM_VFS+:FUNC_W] = FUNC_W'(NUM_VFS);
      local_data[ID_VERSION+:16]     = 16'(VERSION);
    end else if (part_addr == REG_GLOBAL_STATUS) begin
      local_data = global_status;
    end else if (part_addr == REG_WIN_TIMEOUT) begin
      local_data = win_timeout;
    end else begin
      local_err = 1'b1;
    end
  end

  always_comb begin
    queue_pop     = 1'b0;
    cpl_load      = 1'b0;
    cpl_status    = CPL_SC;
    cpl_data      = 1'b0;
    err_load      = 1'b0;
    err_code      = ERR_NONE;
    win_write     = 1'b0;
    db_store      = 1'b0;
    db_index      = head.offset[2+:DB_W];
    db_value      = head.data[31:0];
    go_reg        = 1'b0;
    go_db         = 1'b0;
    win_push      = 1'b0;
    capture_local = 1'b0;

    case (state)
      ST_HEAD: begin
        if (head_valid && !head_held) begin
          if (head_quiesced && (head.region != REGION_NONE)) begin
            // queued before the function reset, dropped without a trace
            queue_pop = 1'b1;
          end else if ((head.kind == HREQ_NP_UR) || (head.kind == HREQ_P_UR)
                       || (head.region == REGION_NONE)) begin
            if (!head_np) begin
              queue_pop = 1'b1;
              err_load  = 1'b1;
              err_code  = (head.kind == HREQ_P_UR) ? ERR_UR_REQUEST : ERR_UNMAPPED_WR;
            end else if (cpl_free) begin
              queue_pop  = 1'b1;
              cpl_load   = 1'b1;
              cpl_status = CPL_UR;
              err_load   = 1'b1;
              err_code   = ERR_UR_REQUEST;
            end
          end else if (head.oversize) begin
            if (!head_read) begin
              queue_pop = 1'b1;
              err_load  = 1'b1;
              err_code  = ERR_CA_SENT;
            end else if (cpl_free) begin
              queue_pop  = 1'b1;
              cpl_load   = 1'b1;
              cpl_status = CPL_CA;
              err_load   = 1'b1;
              err_code   = ERR_CA_SENT;
            end
          end else if (!head_read && head.poisoned) begin
            queue_pop = 1'b1;
            err_load  = 1'b1;
            err_code  = ERR_POISONED_REQ;
          end else if (!head_read && head_be_zero) begin
            queue_pop = 1'b1;
          end else if (head.region == REGION_DOORBELL) begin
            if (head_read) begin
              // doorbells read as zero
              if (cpl_free) begin
                queue_pop = 1'b1;
                cpl_load  = 1'b1;
                cpl_data  = 1'b1;
              end
            end else if (!head_db_ok) begin
              queue_pop = 1'b1;
              err_load  = 1'b1;
              err_code  = ERR_UNMAPPED_WR;
            end else begin
              db_store  = head.first_be != 4'h0;
              queue_pop = !head.two_dw;
              go_db     = head.two_dw;
            end
          end else if (head.region == REGION_WINDOW) begin
            if (!head_read) begin
              win_write = 1'b1;
              queue_pop = win_write_taken;
            end else if (!head_refused) begin
              win_push  = 1'b1;
              queue_pop = 1'b1;
            end else if (cpl_free) begin
              // both read IDs held or the function's own queue full
              queue_pop  = 1'b1;
              cpl_load   = 1'b1;
              cpl_status = CPL_CA;
              err_load   = 1'b1;
              err_code   = ERR_CA_SENT;
            end
          end else begin
            go_reg = 1'b1;
          end
        end
      end

      ST_REG: begin
        capture_local = (part_owner == REG_UNIT_MMIO) && !local_err;
      end

      ST_DB: begin
        db_store  = head.last_be != 4'h0;
        db_index  = head.offset[2+:DB_W] + 1'b1;
        db_value  = head.data[63:32];
        queue_pop = 1'b1;
      end

      ST_REG_DONE: begin
        if (head_quiesced) begin
          queue_pop = 1'b1;
        end else if (!head_read) begin
          queue_pop = 1'b1;
          err_load  = access_err;
          err_code  = ERR_UNMAPPED_WR;
        end else if (cpl_free) begin
          queue_pop  = 1'b1;
          cpl_load   = 1'b1;
          cpl_status = access_err ? CPL_UR : CPL_SC;
          cpl_data   = !access_err;
          err_load   = access_err;
          err_code   = ERR_UR_REQUEST;
        end
      end

      default: ;
    endcase
  end

  // ==========================================================================
  // Window reads
  // ==========================================================================

  // A function's later posted requests are held while a read of it waits for
  // its earlier writes and doorbells, so that a stream of them cannot keep the
  // read waiting.
  assign head_held = !head_from_np && ({1'b0, head_view} < FUNC_LIMIT)
                     && win_hold[head_view[FIDX_W-1:0]];
  assign head_refused = ({1'b0, head_view} < FUNC_LIMIT) && win_refuse[head_view[FIDX_W-1:0]];

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      writes_open[f] = (wr_out[f] != '0) || live_any[f];
    end
  end

  logic                 ar_valid;
  logic                 ar_ready;
  logic [  MM_ID_W-1:0] ar_id;
  logic [MM_ADDR_W-1:0] ar_addr;
  logic [          2:0] ar_size;
  logic                 r_valid;
  logic [  MM_ID_W-1:0] r_id;
  logic [MM_DATA_W-1:0] r_data;
  logic [          1:0] r_resp;

  // the dispatcher's own completion and event go first
  assign win_out_quiesced = ({1'b0, win_out_func} < FUNC_LIMIT)
                            && func.quiesce[win_out_func[FIDX_W-1:0]];
  assign win_take = win_out_valid && (win_out_quiesced || (cpl_free && !cpl_load && !err_load));
  assign win_load = win_take && !win_out_quiesced;

  ebl_mmio_win #(
      .NF(NF)
  ) u_win (
      .clk          (clk),
      .rst_n        (rst_n),
      .quiesce      (func.quiesce),
      .push_valid   (win_push),
      .push_func    (head.func),
      .push_raw     (head.raw),
      .push_offset  (head.offset),
      .push_two_dw  (head.two_dw),
      .push_first_be(head.first_be),
      .push_last_be (head.last_be),
      .refuse       (win_refuse),
      .hold         (win_hold),
      .writes_open  (writes_open),
      .tick_last    (win_tick_last),
      .tick_restart (win_timeout_write),
      .ar_valid     (ar_valid),
      .ar_ready     (ar_ready),
      .ar_id        (ar_id),
      .ar_addr      (ar_addr),
      .ar_size      (ar_size),
      .r_valid      (r_valid),
      .r_id         (r_id),
      .r_data       (r_data),
      .r_resp       (r_resp),
      .out_valid    (win_out_valid),
      .out_take     (win_take),
      .out_func     (win_out_func),
      .out_raw      (win_out_raw),
      .out_offset   (win_out_offset),
      .out_two_dw   (win_out_two_dw),
      .out_first_be (win_out_first_be),
      .out_last_be  (win_out_last_be),
      .out_data     (win_out_data),
      .out_failed   (win_out_failed),
      .live         (win_live),
      .busy         (win_busy)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= ST_HEAD;
      part        <= 1'b0;
      access_err  <= 1'b0;
      req_valid_q <= '0;
      req_owner_q <= REG_UNIT_NONE;
    end else begin
      case (state)
        ST_HEAD: begin
          part       <= 1'b0;
          access_err <= 1'b0;
          if (go_reg) begin
            state <= ST_REG;
          end else if (go_db) begin
            state <= ST_DB;
          end
        end

        ST_DB: state <= ST_HEAD;

        ST_REG: begin
          if (!head_read && (part_be == 4'h0)) begin
            // nothing to write in this DW
            part  <= 1'b1;
            state <= (head.two_dw && !part) ? ST_REG : ST_REG_DONE;
          end else if ((part_owner == REG_UNIT_MMIO) || (part_owner == REG_UNIT_NONE)) begin
            if (part_owner == REG_UNIT_NONE || local_err) begin
              access_err <= 1'b1;
            end
            part  <= 1'b1;
            state <= (head.two_dw && !part) ? ST_REG : ST_REG_DONE;
          end else begin
            req_valid_q[part_owner] <= 1'b1;
            req_owner_q             <= part_owner;
            state                   <= ST_REG_REQ;
          end
        end

        ST_REG_REQ: begin
          if (bus_ready[req_owner_q]) begin
            req_valid_q <= '0;
            state       <= ST_REG_RSP;
          end
        end

        ST_REG_RSP: begin
          if (bus_rsp[req_owner_q]) begin
            if (bus_err[req_owner_q]) begin
              access_err <= 1'b1;
            end
            part  <= 1'b1;
            state <= (head.two_dw && !part) ? ST_REG : ST_REG_DONE;
          end
        end

        ST_REG_DONE: begin
          if (queue_pop) begin
            state <= ST_HEAD;
          end
        end

        default: state <= ST_HEAD;
      endcase
    end
  end

  assign capture_bus = (state == ST_REG_RSP) && bus_rsp[req_owner_q];

  always_ff @(posedge clk) begin
    if (capture_bus) begin
      read_data[part] <= bus_rdata[req_owner_q];
    end else if (capture_local) begin
      read_data[part] <= local_data;
    end
  end

  // ==========================================================================
  // Window timeout register
  // ==========================================================================

  logic [31:0] win_timeout_act;

  assign win_timeout_write = (state == ST_REG) && !head_read && (part_owner == REG_UNIT_MMIO)
                             && (part_addr == REG_WIN_TIMEOUT);
  assign win_timeout_act   = (win_timeout < WIN_TIMEOUT_MIN) ? WIN_TIMEOUT_MIN : win_timeout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_timeout   <= WIN_TIMEOUT_RESET;
      win_tick_last <= WIN_PERIOD_W'((WIN_TIMEOUT_RESET >> 3) - 1);
    end else begin
      if (win_timeout_write) begin
        for (int b = 0; b < 4; b++) begin
          if (part_be[b]) begin
            win_timeout[8*b+:8] <= part_wdata[8*b+:8];
          end
        end
        win_timeout[2:0] <= 3'd0;
      end
      win_tick_last <= WIN_PERIOD_W'((win_timeout_act >> 3) - 1);
    end
  end

  // ==========================================================================
  // Register buses
  // ==========================================================================

  logic                  bus_write;
  logic [    FUNC_W-1:0] bus_func;
  logic [REG_ADDR_W-1:0] bus_addr;
  logic [          31:0] bus_wdata;
  logic [           3:0] bus_be;

  always_ff @(posedge clk) begin
    if (state == ST_REG) begin
      bus_write <= !head_read;
      bus_func  <= head.func;
      bus_addr  <= part_addr;
      bus_wdata <= part_wdata;
      bus_be    <= part_be;
    end
  end

  ebl_mmio_regbus u_regbus (
      .req_valid(req_valid_q),
      .req_write(bus_write),
      .req_func (bus_func),
      .req_addr (bus_addr),
      .req_wdata(bus_wdata),
      .req_be   (bus_be),
      .bus_ready(bus_ready),
      .bus_rsp  (bus_rsp),
      .bus_rdata(bus_rdata),
      .bus_err  (bus_err),
      .reg_err  (reg_err),
      .reg_dma  (reg_dma),
      .reg_walk (reg_walk),
      .reg_inval(reg_inval),
      .reg_tx   (reg_tx),
      .reg_msix (reg_msix)
  );

  // ==========================================================================
  // Completions
  // ==========================================================================

  entry_t                       src;
  logic                         src_load;
  ebl_cpl_status_e              src_status;
  logic                         src_data;
  logic                         src_err;
  ebl_err_code_e                src_code;
  logic            [       2:0] src_attr;
  logic            [ RID_W-1:0] src_completer;
  logic            [FUNC_W-1:0] cpl_func;

  entry_t win_entry;

  always_comb begin
    win_entry          = '0;
    win_entry.kind     = HREQ_MRD;
    win_entry.region   = REGION_WINDOW;
    win_entry.func     = win_out_func;
    win_entry.offset   = win_out_offset;
    win_entry.two_dw   = win_out_two_dw;
    win_entry.first_be = win_out_first_be;
    win_entry.last_be  = win_out_last_be;
    win_entry.raw      = win_out_raw;
  end

  // the dispatcher and the window reads never load in the same cycle
  assign src        = win_load ? win_entry : head;
  assign src_load   = cpl_load || win_load;
  assign src_status = win_load ? (win_out_failed ? CPL_CA : CPL_SC) : cpl_status;
  assign src_data   = win_load ? !win_out_failed : cpl_data;
  assign src_err    = err_load || (win_load && win_out_failed);
  assign src_code   = win_load ? ERR_CA_SENT : err_code;

  logic unused_source_fields;
  assign unused_source_fields = ^{src.data, src.region, src.oversize, src.poisoned};

  assign src_completer = ({1'b0, src.func} < FUNC_LIMIT) ? func.rid[src.func[FIDX_W-1:0]] : func.rid[0];
  assign cpl_free = !cpl.valid;

  always_comb begin
    src_attr           = '0;
    src_attr[ATTR_NS]  = src.raw[HDR_NS];
    src_attr[ATTR_RO]  = src.raw[HDR_RO];
    src_attr[ATTR_IDO] = src.raw[HDR_IDO];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl.valid <= 1'b0;
    end else if (src_load) begin
      cpl.valid <= 1'b1;
    end else if (cpl.ready) begin
      cpl.valid <= 1'b0;
    end
  end

  // A completion for an unsupported type has a byte count of 4 and a lower
  // address of 0, as for any completion of a request other than a memory read.
  always_ff @(posedge clk) begin
    if (src_load) begin
      cpl.hdr.completer <= src_completer;
      cpl.hdr.status    <= src_status;
      cpl.hdr.bcm       <= 1'b0;
      cpl.hdr.requester <= src.raw[HDR_REQ+:RID_W];
      cpl.hdr.tag       <= {src.raw[HDR_T9], src.raw[HDR_T8], src.raw[HDR_TAG+:8]};
      cpl.hdr.tc        <= src.raw[HDR_TC+:3];
      cpl.hdr.attr      <= src_attr;
      cpl.hdr.ep        <= 1'b0;
      cpl.hdr.length    <= src_data ? (src.two_dw ? LEN_W'(2) : LEN_W'(1)) : '0;
      cpl.has_data      <= src_data;
      if (win_load) begin
        cpl.data <= src_data ? win_out_data : '0;
      end else begin
        cpl.data <= (src_data && (state != ST_HEAD)) ? read_data : '0;
      end
      if (src.kind == HREQ_MRD) begin
        cpl.hdr.byte_count <= read_bytes(src.raw[0+:LEN_W], src.first_be, src.last_be);
        cpl.hdr.lower_addr <= {src.offset[LA_W-1:2], low_byte(src.first_be)};
      end else begin
        cpl.hdr.byte_count <= BC_W'(4);
        cpl.hdr.lower_addr <= '0;
      end
    end
  end

  // ==========================================================================
  // Error events
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid <= 1'b0;
    end else begin
      err.valid <= src_err;
    end
  end

  always_ff @(posedge clk) begin
    if (src_err) begin
      err.func <= src.func;
      err.code <= src_code;
      err.hdr  <= src.raw;
    end
  end

  // ==========================================================================
  // AXI master and doorbells
  // ==========================================================================

  logic              db_commit;
  logic [FUNC_W-1:0] db_commit_func;
  logic              axi_busy;
  logic              fwd_valid;
  logic              fwd_ready;
  logic [FUNC_W-1:0] fwd_func;
  logic [  DB_W-1:0] fwd_index;
  logic [      31:0] fwd_value;

  ebl_mmio_db #(
      .NF(NF)
  ) u_db (
      .clk         (clk),
      .rst_n       (rst_n),
      .quiesce     (func.quiesce),
      .store_valid (db_store),
      .store_func  (head.func),
      .store_index (db_index),
      .store_value (db_value),
      .live_any    (live_any),
      .commit_valid(db_commit),
      .commit_func (db_commit_func),
      .fwd_valid   (fwd_valid),
      .fwd_ready   (fwd_ready),
      .fwd_func    (fwd_func),
      .fwd_index   (fwd_index),
      .fwd_value   (fwd_value)
  );

  ebl_mmio_axi #(
      .NF      (NF),
      .WR_OUT_W(WR_OUT_W)
  ) u_axi (
      .clk           (clk),
      .rst_n         (rst_n),
      .axi           (axi),
      .win_valid     (win_write),
      .win_taken     (win_write_taken),
      .win_func      (head.func),
      .win_offset    (head.offset),
      .win_two_dw    (head.two_dw),
      .win_first_be  (head.first_be),
      .win_last_be   (head.last_be),
      .win_data      (head.data),
      .db_valid      (fwd_valid),
      .db_ready      (fwd_ready),
      .db_func       (fwd_func),
      .db_index      (fwd_index),
      .db_value      (fwd_value),
      .db_commit     (db_commit),
      .db_commit_func(db_commit_func),
      .ar_valid      (ar_valid),
      .ar_ready      (ar_ready),
      .ar_id         (ar_id),
      .ar_addr       (ar_addr),
      .ar_size       (ar_size),
      .r_valid       (r_valid),
      .r_id          (r_id),
      .r_data        (r_data),
      .r_resp        (r_resp),
      .wr_out        (wr_out),
      .busy          (axi_busy)
  );

  // ==========================================================================
  // Global status and reset acknowledge
  // ==========================================================================

  localparam int GS_LINK_UP = 0;
  localparam int GS_FLR = 1;
  localparam int GS_AXI_BUSY = 2;

  always_comb begin
    global_status              = '0;
    global_status[GS_LINK_UP]  = func.link_up;
    global_status[GS_FLR]      = |func.quiesce;
    global_status[GS_AXI_BUSY] = axi_busy || win_busy;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flr_ack <= '0;
    end else begin
      for (int f = 0; f < NF; f++) begin
        flr_ack[f] <= func.quiesce[f] && (queued_live[f] == '0) && (wr_out[f] == '0)
                      && !live_any[f] && !(cpl.valid && (cpl_func == FUNC_W'(f)))
                      && !win_live[f];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (src_load) begin
      cpl_func <= src.func;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{func.bme, func.mps, func.mrrs, func.msix_en, func.msix_mask,
                           axi.rresp[0], hreq.bar, hreq.hdr};

endmodule
