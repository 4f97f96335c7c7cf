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

  localparam int WR_OUT_W = 6;
  localparam int WR_SEQ_W = WR_OUT_W + 1;
  localparam logic [FUNC_W:0] FUNC_LIMIT = (FUNC_W + 1)'(NF);
  localparam int FIDX_W = (NF > 1) ? $clog2(NF) : 1;
  localparam int LIDX_W = $clog2(NF + 1);
  localparam int POSTED_DEPTH = 16;
  localparam int POSTED_CAP = 4;
  localparam int PIDX_W = $clog2(POSTED_DEPTH);
  localparam int NP_DEPTH = 16;
  localparam int NIDX_W = $clog2(NP_DEPTH);
  localparam int HOLD_LIMIT = 256;

  typedef ebl_mmio_entry_t entry_t;

  // ==========================================================================
  // Request queues
  // ==========================================================================

  entry_t [POSTED_DEPTH-1:0] posted_entry;
  logic   [POSTED_DEPTH-1:0] posted_head;
  logic   [POSTED_DEPTH-1:0] posted_after;
  logic   [POSTED_DEPTH-1:0] posted_stuck;
  logic                      posted_pop;
  logic   [      PIDX_W-1:0] posted_idx;
  logic                      arrive_drop;
  logic   [      FUNC_W-1:0] arrive_drop_func;
  entry_t [    NP_DEPTH-1:0] np_entry;
  logic   [    NP_DEPTH-1:0] np_head;
  logic   [    NP_DEPTH-1:0] np_after;
  logic   [    NP_DEPTH-1:0] np_answer_head;
  logic   [            NF:0] np_mark;
  logic                      np_pop;
  logic                      np_pop_answer;
  logic   [      NIDX_W-1:0] np_idx;
  logic   [          NF-1:0] queued;

  ebl_mmio_queue #(
      .NF          (NF),
      .POSTED_DEPTH(POSTED_DEPTH),
      .POSTED_CAP  (POSTED_CAP),
      .HOLD_LIMIT  (HOLD_LIMIT),
      .NP_DEPTH    (NP_DEPTH)
  ) u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .quiesce         (func.quiesce),
      .hreq            (hreq),
      .posted_entry    (posted_entry),
      .posted_head     (posted_head),
      .posted_after    (posted_after),
      .posted_stuck    (posted_stuck),
      .posted_pop      (posted_pop),
      .posted_pop_idx  (posted_idx),
      .arrive_drop     (arrive_drop),
      .arrive_drop_func(arrive_drop_func),
      .np_entry        (np_entry),
      .np_head         (np_head),
      .np_after        (np_after),
      .np_answer_head  (np_answer_head),
      .np_mark         (np_mark),
      .np_pop          (np_pop),
      .np_pop_answer   (np_pop_answer),
      .np_pop_idx      (np_idx),
      .queued          (queued)
  );

  // ==========================================================================
  // Shared state of the dispatcher
  // ==========================================================================

  // Window reads
  logic                                          win_push;
  logic            [       NF-1:0]               win_refuse;
  logic            [       NF-1:0]               win_live;
  logic                                          win_busy;
  logic                                          win_out_valid;
  logic                                          win_take;
  logic                                          win_load;
  logic            [   FUNC_W-1:0]               win_out_func;
  logic            [    HDR_W-1:0]               win_out_raw;
  logic            [   BAR0_W-1:0]               win_out_offset;
  logic                                          win_out_two_dw;
  logic            [     BE_W-1:0]               win_out_first_be;
  logic            [     BE_W-1:0]               win_out_last_be;
  logic            [MM_DATA_W-1:0]               win_out_data;
  logic                                          win_out_failed;
  logic                                          win_out_quiesced;
  logic                                          win_first;

  // completion and error stages
  logic                                          cpl_free;
  logic                                          cpl_load;
  ebl_cpl_status_e                               cpl_status;
  logic                                          cpl_data;
  logic                                          err_load;
  ebl_err_code_e                                 err_code;

  // AXI writes and doorbells
  logic                                          win_write;
  logic                                          win_write_taken;
  logic                                          win_open;
  logic            [       NF-1:0]               room;
  logic            [       NF-1:0]               fwd_room;
  logic            [       NF-1:0]               fwd_want;
  logic            [       NF-1:0]               fwd_taking;
  logic                                          db_store;
  logic            [   FUNC_W-1:0]               db_func;
  logic            [     DB_W-1:0]               db_index;
  logic            [     DW_W-1:0]               db_value;
  logic                                          db_second;
  logic            [   FUNC_W-1:0]               db_second_func;
  logic            [     DB_W-1:0]               db_second_index;
  logic            [     DW_W-1:0]               db_second_value;
  logic                                          db_second_store;
  logic            [       NF-1:0]               live_any;
  logic            [       NF-1:0]               marked_any;
  logic            [       NF-1:0][WR_SEQ_W-1:0] wr_issued;
  logic            [       NF-1:0][WR_SEQ_W-1:0] wr_answered;
  logic            [       NF-1:0][WR_SEQ_W-1:0] fwd_taken;
  logic            [       NF-1:0][WR_SEQ_W-1:0] fwd_sent;
  logic            [       NF-1:0]               wr_give_up;
  logic            [       NF-1:0]               wr_failed;
  logic            [       NF-1:0]               wr_open;
  logic                                          evt_valid;
  logic            [   FUNC_W-1:0]               evt_func;
  logic                                          evt_take;

  // Register accesses
  logic                                          reg_wr_free;
  logic                                          reg_wr_free_next;
  logic                                          reg_pick_free;
  logic                                          reg_wr_load;
  logic                                          reg_rd_free;
  logic                                          reg_rd_load;
  logic                                          reg_rd_done;
  logic                                          reg_rd_take;
  entry_t                                        reg_rd_entry;
  logic                                          reg_rd_error;
  logic                                          reg_rd_quiesced;
  logic            [          1:0][    DW_W-1:0] reg_rd_data;
  logic                                          reg_evt_valid;
  logic            [   FUNC_W-1:0]               reg_evt_func;
  logic            [    HDR_W-1:0]               reg_evt_raw;
  logic            [     DW_W-1:0]               win_timeout_act;
  logic            [       NF-1:0]               reg_live;
  logic            [     DW_W-1:0]               global_status;

  function automatic logic func_flag(input logic [NF-1:0] flags, input logic [FUNC_W-1:0] number);
    return ({1'b0, number} < FUNC_LIMIT) ? flags[number[FIDX_W-1:0]] : 1'b0;
  endfunction

  // ==========================================================================
  // Completion and event slots
  // ==========================================================================

  // Events of register writes come first, then a finished register read,
  // then a window read that lost the port before, then the dispatcher. A
  // finished register read takes the completion stage whole, with or without
  // an error, so the dispatcher sends neither a completion nor an event in
  // that cycle.
  logic reg_rd_cpl;
  logic err_free;
  logic cpl_open;

  assign reg_rd_quiesced = func_flag(func.quiesce, reg_rd_entry.func);
  assign reg_rd_cpl = reg_rd_done && !reg_rd_quiesced && cpl_free && !win_first && !reg_evt_valid;
  assign reg_rd_take = reg_rd_done && (reg_rd_quiesced || reg_rd_cpl);
  assign err_free = !reg_evt_valid && !win_first && !reg_rd_cpl;
  assign cpl_open = cpl_free && err_free;

  // ==========================================================================
  // Posted candidates
  // ==========================================================================

  // Each list head is checked for whether it can leave, so a head that
  // cannot is skipped and holds back only its own function. The entry
  // behind the held head is a candidate too, so that one function can still
  // dispatch every cycle. The dispatch stage checks the picked entry again
  // with the state of its own cycle and drops it if it is not yet a head.
  function automatic logic posted_ok(input ebl_hreq_kind_e kind, input ebl_region_e region,
                                     input logic oversize, input logic poisoned,
                                     input logic two_dw, input logic [BE_W-1:0] first_be,
                                     input logic [BE_W-1:0] last_be, input logic quiesced,
                                     input logic failed, input logic has_room,
                                     input logic errors_free, input logic second_store,
                                     input logic window_open, input logic write_free);
    logic be_zero;
    logic db_ok;
    be_zero = (first_be == '0) && (!two_dw || (last_be == '0));
    db_ok   = ((first_be == '0) || (first_be == '1))
              && (!two_dw || (last_be == '0) || (last_be == '1));
    if (quiesced && (region != REGION_NONE)) begin
      return 1'b1;
    end else if ((kind == HREQ_P_UR) || (region == REGION_NONE) || oversize || poisoned) begin
      return errors_free;
    end else if (be_zero) begin
      return 1'b1;
    end else if (region == REGION_DOORBELL) begin
      return db_ok ? !second_store : errors_free;
    end else if (region == REGION_WINDOW) begin
      return failed ? errors_free : (has_room && window_open);
    end
    return write_free;
  endfunction

  // A window read waits while the second DW of a doorbell write is stored,
  // so that it marks that doorbell.
  function automatic logic np_ok(input ebl_hreq_kind_e kind, input ebl_region_e region,
                                 input logic oversize, input logic quiesced, input logic refused,
                                 input logic open, input logic read_free,
                                 input logic second_store);
    if (!read_free || second_store) begin
      return 1'b0;
    end else if (quiesced && (region != REGION_NONE)) begin
      return 1'b1;
    end else if ((kind == HREQ_NP_UR) || (region == REGION_NONE) || oversize
                 || (region == REGION_DOORBELL)) begin
      return open;
    end else if (region == REGION_WINDOW) begin
      return !refused || open;
    end
    return 1'b1;
  endfunction

  logic                    held_valid;
  logic                    held_np;
  logic                    held_two_dw_write;
  logic [POSTED_DEPTH-1:0] posted_can;
  logic [POSTED_DEPTH-1:0] posted_held;
  logic [POSTED_DEPTH-1:0] posted_next;

  assign posted_next = (held_valid && !held_np) ? posted_after : '0;

  always_comb begin
    for (int e = 0; e < POSTED_DEPTH; e++) begin
      logic quiesced;
      logic failed;
      logic has_room;
      logic stuck_region;
      quiesced     = func_flag(func.quiesce, posted_entry[e].func);
      failed       = func_flag(wr_failed, posted_entry[e].func);
      has_room     = func_flag(room, posted_entry[e].func);
      stuck_region = !quiesced && (posted_entry[e].kind != HREQ_P_UR)
                     && (posted_entry[e].region == REGION_WINDOW) && !posted_entry[e].oversize
                     && !posted_entry[e].poisoned
                     && !((posted_entry[e].first_be == '0)
                          && (!posted_entry[e].two_dw || (posted_entry[e].last_be == '0)));
      posted_can[e]   = (posted_head[e] || posted_next[e])
                        && posted_ok(posted_entry[e].kind, posted_entry[e].region,
                                     posted_entry[e].oversize, posted_entry[e].poisoned,
                                     posted_entry[e].two_dw, posted_entry[e].first_be,
                                     posted_entry[e].last_be, quiesced, failed, has_room, err_free,
                                     db_second_store, win_open,
                                     posted_held[e] ? reg_wr_free_next : reg_pick_free);
      posted_stuck[e] = posted_head[e] && stuck_region && !failed && !has_room;
    end
  end

  logic [POSTED_DEPTH-1:0][FUNC_W-1:0] posted_func;
  logic [    NP_DEPTH-1:0][FUNC_W-1:0] np_func;

  always_comb begin
    for (int e = 0; e < POSTED_DEPTH; e++) begin
      posted_func[e] = posted_entry[e].func;
    end
    for (int e = 0; e < NP_DEPTH; e++) begin
      np_func[e] = np_entry[e].func;
    end
  end

  logic                    posted_found;
  logic [POSTED_DEPTH-1:0] posted_gnt;
  logic                    pick_posted;
  logic [      PIDX_W-1:0] pick_posted_idx;

  ebl_rr_arb #(
      .N    (POSTED_DEPTH),
      .IDX_W(PIDX_W)
  ) u_posted_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (posted_can & ~posted_held),
      .advance  (pick_posted),
      .gnt      (posted_gnt),
      .gnt_valid(posted_found),
      .gnt_idx  (pick_posted_idx)
  );

  // ==========================================================================
  // Non-posted candidates
  // ==========================================================================

  logic [NP_DEPTH-1:0] np_can;
  logic [NP_DEPTH-1:0] np_answer_can;
  logic [NP_DEPTH-1:0] np_held;
  logic [NP_DEPTH-1:0] np_next;

  // An answer is picked without waiting for the completion stage, which is
  // checked at dispatch, so answers leave every second cycle while the
  // completions are taken at once. The entry behind a held answer is not a
  // candidate, because the completion stage is still busy in its dispatch
  // cycle.
  assign np_next       = (held_valid && held_np) ? np_after : '0;
  assign np_answer_can = np_answer_head;

  always_comb begin
    for (int e = 0; e < NP_DEPTH; e++) begin
      np_can[e] = (np_head[e] || np_next[e])
                  && np_ok(np_entry[e].kind, np_entry[e].region, np_entry[e].oversize,
                           func_flag(func.quiesce, np_entry[e].func),
                           func_flag(win_refuse, np_entry[e].func), cpl_open, reg_rd_free,
                           db_second_store);
    end
  end

  logic                np_found;
  logic [NP_DEPTH-1:0] np_gnt;
  logic                pick_np;
  logic [  NIDX_W-1:0] pick_np_idx;

  ebl_rr_arb #(
      .N    (NP_DEPTH),
      .IDX_W(NIDX_W)
  ) u_np_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      ((np_can | np_answer_can) & ~np_held),
      .advance  (pick_np),
      .gnt      (np_gnt),
      .gnt_valid(np_found),
      .gnt_idx  (pick_np_idx)
  );

  // ==========================================================================
  // Dispatcher
  // ==========================================================================

  // One head is picked a cycle and acted on in the next. Posted and
  // non-posted take turns when both can go.
  logic   np_turn;
  logic   take_np;
  logic   take_answer;
  logic   held_answer;
  logic   head_marked;
  logic   take_posted;
  entry_t head;
  logic   head_quiesced;
  logic   head_read;
  logic   head_np;
  logic   head_be_zero;
  logic   head_db_ok;
  logic   head_refused;
  logic   head_wr_failed;
  logic   head_room;
  logic   queue_pop;

  logic [2**LIDX_W-1:0] mark_slot;

  assign pick_np     = np_found && (np_turn || !posted_found);
  assign pick_posted = posted_found && !pick_np;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      np_turn <= 1'b0;
    end else if (pick_np) begin
      np_turn <= 1'b0;
    end else if (pick_posted && np_found) begin
      np_turn <= 1'b1;
    end
  end

  // Pick stage. The picked entry stays in its list until it leaves, so it
  // is masked from the next pick and the ordering of the lists still holds.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid  <= 1'b0;
      held_np     <= 1'b0;
      held_answer <= 1'b0;
      posted_held <= '0;
      np_held     <= '0;
    end else begin
      held_valid  <= pick_np || pick_posted;
      held_np     <= pick_np;
      held_answer <= pick_np && |(np_gnt & np_answer_can);
      posted_held <= pick_posted ? posted_gnt : '0;
      np_held     <= pick_np ? np_gnt : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_np || pick_posted) begin
      head <= pick_np ? np_entry[pick_np_idx] : posted_entry[pick_posted_idx];
    end
    if (pick_posted) begin
      posted_idx <= pick_posted_idx;
    end
    if (pick_np) begin
      np_idx <= pick_np_idx;
    end
  end

  // Dispatch stage. A head that can no longer leave stays in its list for a
  // later pick.
  assign head_room   = func_flag(room, head.func);
  assign take_np     = held_valid && held_np && |(np_held & np_head)
                       && np_ok(head.kind, head.region, head.oversize, head_quiesced,
                                head_refused, cpl_open, reg_rd_free, db_second_store);
  assign take_answer = held_valid && held_np && held_answer && |(np_held & np_answer_head)
                       && head_marked && cpl_open;
  assign take_posted = held_valid && !held_np && |(posted_held & posted_head)
                       && posted_ok(head.kind, head.region, head.oversize, head.poisoned,
                                    head.two_dw, head.first_be, head.last_be, head_quiesced,
                                    head_wr_failed, head_room, err_free, db_second_store,
                                    win_open, reg_wr_free);

  assign head_quiesced = func_flag(func.quiesce, head.func);

  // A register write is picked for the job as it will be in the dispatch
  // cycle, and a held two-DW register write keeps the job for that cycle.
  assign held_two_dw_write = held_valid && !held_np && (head.region == REGION_REG) && head.two_dw;
  assign reg_pick_free = reg_wr_free_next && !held_two_dw_write;

  assign head_read = head.kind == HREQ_MRD;
  assign head_np = (head.kind == HREQ_MRD) || (head.kind == HREQ_NP_UR);
  assign head_be_zero = (head.first_be == '0) && (!head.two_dw || (head.last_be == '0));
  assign head_db_ok     = ((head.first_be == '0) || (head.first_be == '1))
                          && (!head.two_dw || (head.last_be == '0) || (head.last_be == '1));
  assign head_refused = func_flag(win_refuse, head.func);
  assign head_wr_failed = func_flag(wr_failed, head.func);
  // The marks are read through a copy padded with zeros up to a power of
  // two, so that no list number reads past the end.
  assign mark_slot = (2 ** LIDX_W)'(np_mark);
  assign head_marked = mark_slot[({1'b0, head.func} < FUNC_LIMIT) ? LIDX_W'(head.func) : LIDX_W'(NF)];

  always_comb begin
    queue_pop   = 1'b0;
    cpl_load    = 1'b0;
    cpl_status  = CPL_SC;
    cpl_data    = 1'b0;
    err_load    = 1'b0;
    err_code    = ERR_NONE;
    win_write   = 1'b0;
    db_store    = 1'b0;
    db_second   = 1'b0;
    win_push    = 1'b0;
    reg_wr_load = 1'b0;
    reg_rd_load = 1'b0;

    if (take_np || take_posted || take_answer) begin
      if (head_quiesced && (head.region != REGION_NONE)) begin
        // Requests queued before the function reset are dropped without a
        // trace.
        queue_pop = 1'b1;
      end else if ((head.kind == HREQ_NP_UR) || (head.kind == HREQ_P_UR)
                   || (head.region == REGION_NONE)) begin
        queue_pop = 1'b1;
        err_load  = 1'b1;
        if (!head_np) begin
          err_code = (head.kind == HREQ_P_UR) ? ERR_UR_REQUEST : ERR_UNMAPPED_WR;
        end else begin
          cpl_load   = 1'b1;
          cpl_status = CPL_UR;
          err_code   = ERR_UR_REQUEST;
        end
      end else if (take_answer) begin
        // Read of a held function, answered without being performed
        queue_pop  = 1'b1;
        cpl_load   = 1'b1;
        cpl_status = CPL_CA;
        err_load   = 1'b1;
        err_code   = ERR_CA_SENT;
      end else if (head.oversize) begin
        queue_pop = 1'b1;
        err_load  = 1'b1;
        err_code  = ERR_CA_SENT;
        if (head_read) begin
          cpl_load   = 1'b1;
          cpl_status = CPL_CA;
        end
      end else if (!head_read && head.poisoned) begin
        queue_pop = 1'b1;
        err_load  = 1'b1;
        err_code  = ERR_POISONED_REQ;
      end else if (!head_read && head_be_zero) begin
        queue_pop = 1'b1;
      end else if (head.region == REGION_DOORBELL) begin
        queue_pop = 1'b1;
        if (head_read) begin
          // doorbells read as zero
          cpl_load = 1'b1;
          cpl_data = 1'b1;
        end else if (!head_db_ok) begin
          err_load = 1'b1;
          err_code = ERR_UNMAPPED_WR;
        end else begin
          db_store  = head.first_be != '0;
          db_second = head.two_dw && (head.last_be != '0);
        end
      end else if (head.region == REGION_WINDOW) begin
        if (!head_read && head_wr_failed) begin
          // Given-up writes awaiting B
          queue_pop = 1'b1;
          err_load  = 1'b1;
          err_code  = ERR_WIN_WR_TIMEOUT;
        end else if (!head_read) begin
          win_write = 1'b1;
          queue_pop = win_write_taken;
        end else if (!head_refused) begin
          win_push  = 1'b1;
          queue_pop = 1'b1;
        end else begin
          // Read IDs held, queue full or writes given up
          queue_pop  = 1'b1;
          cpl_load   = 1'b1;
          cpl_status = CPL_CA;
          err_load   = 1'b1;
          err_code   = ERR_CA_SENT;
        end
      end else if (head_read) begin
        reg_rd_load = 1'b1;
        queue_pop   = 1'b1;
      end else begin
        reg_wr_load = 1'b1;
        queue_pop   = 1'b1;
      end
    end
  end

  assign posted_pop        = take_posted && queue_pop;
  assign np_pop            = (take_np || take_answer) && queue_pop;
  assign np_pop_answer     = take_answer;

  // Requests leaving the queues, for the function reset
  assign hreq.done[0]      = queue_pop;
  assign hreq.done_func[0] = head.func;
  assign hreq.done[1]      = arrive_drop;
  assign hreq.done_func[1] = arrive_drop_func;

  // Second DW of a doorbell write, stored in the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      db_second_store <= 1'b0;
    end else begin
      db_second_store <= db_second;
    end
  end

  always_ff @(posedge clk) begin
    if (db_second) begin
      db_second_func  <= head.func;
      db_second_index <= head.offset[2+:DB_W] + 1'b1;
      db_second_value <= head.data[DW_W+:DW_W];
    end
  end

  assign db_func  = db_second_store ? db_second_func : head.func;
  assign db_index = db_second_store ? db_second_index : head.offset[2+:DB_W];
  assign db_value = db_second_store ? db_second_value : head.data[0+:DW_W];

  // ==========================================================================
  // Register accesses
  // ==========================================================================

  ebl_mmio_reg #(
      .NF     (NF),
      .NUM_VFS(NUM_VFS)
  ) u_reg (
      .clk            (clk),
      .rst_n          (rst_n),
      .quiesce        (func.quiesce),
      .global_status  (global_status),
      .wr_load        (reg_wr_load),
      .wr_entry       (head),
      .wr_free        (reg_wr_free),
      .wr_free_next   (reg_wr_free_next),
      .rd_load        (reg_rd_load),
      .rd_entry_in    (head),
      .rd_free        (reg_rd_free),
      .rd_done        (reg_rd_done),
      .rd_entry       (reg_rd_entry),
      .rd_error       (reg_rd_error),
      .rd_data        (reg_rd_data),
      .rd_take        (reg_rd_take),
      .evt_valid      (reg_evt_valid),
      .evt_func       (reg_evt_func),
      .evt_raw        (reg_evt_raw),
      .win_timeout_act(win_timeout_act),
      .live           (reg_live),
      .reg_err        (reg_err),
      .reg_dma        (reg_dma),
      .reg_walk       (reg_walk),
      .reg_inval      (reg_inval),
      .reg_tx         (reg_tx),
      .reg_msix       (reg_msix)
  );

  // ==========================================================================
  // Window reads
  // ==========================================================================

  logic                  ar_valid;
  logic                  ar_ready;
  logic [   MM_ID_W-1:0] ar_id;
  logic [ MM_ADDR_W-1:0] ar_addr;
  logic [AXI_SIZE_W-1:0] ar_size;
  logic                  r_valid;
  logic [   MM_ID_W-1:0] r_id;
  logic [ MM_DATA_W-1:0] r_data;
  logic [AXI_RESP_W-1:0] r_resp;

  // The other sources' completions and events go first.
  assign win_out_quiesced = func_flag(func.quiesce, win_out_func);
  assign win_take = win_out_valid && (win_out_quiesced
                                      || (cpl_free && !cpl_load && !err_load && !reg_rd_cpl
                                          && !reg_evt_valid));

  // A finished read that lost the completion port wins the next time, so a
  // stream of other completions cannot starve window reads.
  logic win_turn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_turn <= 1'b0;
    end else if (win_take) begin
      win_turn <= 1'b0;
    end else if (win_out_valid && (cpl_load || err_load || reg_rd_cpl)) begin
      win_turn <= 1'b1;
    end
  end

  assign win_first = win_out_valid && win_turn;
  assign win_load  = win_take && !win_out_quiesced;

  ebl_mmio_win #(
      .NF      (NF),
      .WR_SEQ_W(WR_SEQ_W)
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
      .wr_issued    (wr_issued),
      .wr_answered  (wr_answered),
      .fwd_taken    (fwd_taken),
      .fwd_sent     (fwd_sent),
      .wr_give_up   (wr_give_up),
      .wr_failed    (wr_failed),
      .marked_any   (marked_any),
      .timeout      (win_timeout_act),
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

  // ==========================================================================
  // Completions and error events
  // ==========================================================================

  logic                         cpl_busy;
  logic            [FUNC_W-1:0] cpl_func;

  // A finished register read uses the dispatcher's slot.
  entry_t                       cpl_head;
  logic                         cpl_head_load;
  ebl_cpl_status_e              cpl_head_status;
  logic                         cpl_head_data;
  logic                         cpl_head_err;
  ebl_err_code_e                cpl_head_code;

  always_comb begin
    if (reg_rd_cpl) begin
      cpl_head        = reg_rd_entry;
      cpl_head_load   = 1'b1;
      cpl_head_status = reg_rd_error ? CPL_UR : CPL_SC;
      cpl_head_data   = !reg_rd_error;
      cpl_head_err    = reg_rd_error;
      cpl_head_code   = ERR_UR_REQUEST;
    end else begin
      cpl_head        = head;
      cpl_head_load   = cpl_load;
      cpl_head_status = cpl_status;
      cpl_head_data   = cpl_data;
      cpl_head_err    = err_load;
      cpl_head_code   = err_code;
    end
  end

  ebl_mmio_cpl #(
      .NF(NF)
  ) u_cpl (
      .clk           (clk),
      .rst_n         (rst_n),
      .rid           (func.rid),
      .head          (cpl_head),
      .cpl_load      (cpl_head_load),
      .cpl_status    (cpl_head_status),
      .cpl_data      (cpl_head_data),
      .err_load      (cpl_head_err),
      .err_code      (cpl_head_code),
      .reg_data      (reg_rd_data),
      .reg_data_valid(reg_rd_cpl),
      .bus_evt_valid (reg_evt_valid),
      .bus_evt_func  (reg_evt_func),
      .bus_evt_raw   (reg_evt_raw),
      .win_load      (win_load),
      .win_func      (win_out_func),
      .win_raw       (win_out_raw),
      .win_offset    (win_out_offset),
      .win_two_dw    (win_out_two_dw),
      .win_first_be  (win_out_first_be),
      .win_last_be   (win_out_last_be),
      .win_data      (win_out_data),
      .win_failed    (win_out_failed),
      .evt_valid     (evt_valid),
      .evt_func      (evt_func),
      .evt_take      (evt_take),
      .cpl           (cpl),
      .err           (err),
      .cpl_free      (cpl_free),
      .cpl_busy      (cpl_busy),
      .cpl_func      (cpl_func)
  );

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
  logic [  DW_W-1:0] fwd_value;

  ebl_mmio_db #(
      .NF(NF)
  ) u_db (
      .clk         (clk),
      .rst_n       (rst_n),
      .quiesce     (func.quiesce),
      .store_valid (db_store || db_second_store),
      .store_func  (db_func),
      .store_index (db_index),
      .store_value (db_value),
      .live_any    (live_any),
      .fwd_room    (fwd_room),
      .fwd_want    (fwd_want),
      .taking      (fwd_taking),
      .mark_valid  (win_push),
      .mark_func   (head.func),
      .marked_any  (marked_any),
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
      .WR_OUT_W(WR_OUT_W),
      .WR_SEQ_W(WR_SEQ_W)
  ) u_axi (
      .clk           (clk),
      .rst_n         (rst_n),
      .axi           (axi),
      .room          (room),
      .fwd_room      (fwd_room),
      .fwd_want      (fwd_want),
      .taking        (fwd_taking),
      .win_open      (win_open),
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
      .timeout       (win_timeout_act),
      .drop_valid    (arrive_drop),
      .drop_func     (arrive_drop_func),
      .wr_issued     (wr_issued),
      .wr_answered   (wr_answered),
      .fwd_taken     (fwd_taken),
      .fwd_sent      (fwd_sent),
      .wr_give_up    (wr_give_up),
      .wr_failed     (wr_failed),
      .wr_open       (wr_open),
      .evt_valid     (evt_valid),
      .evt_func      (evt_func),
      .evt_take      (evt_take),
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
        flr_ack[f] <= func.quiesce[f] && !queued[f] && !wr_open[f]
                      && !live_any[f] && !(cpl_busy && (cpl_func == FUNC_W'(f)))
                      && !win_live[f] && !reg_live[f]
                      && !(db_second_store && (db_second_func == FUNC_W'(f)));
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{func.bme, func.mps, func.mrrs, func.msix_en, func.msix_mask,
                           axi.rresp[0], posted_gnt, np_gnt};

endmodule
