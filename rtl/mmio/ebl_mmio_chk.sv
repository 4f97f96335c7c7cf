// ============================================================================
// ebl_mmio_chk.sv : assertions of the MMIO target
// ============================================================================

module ebl_mmio_chk
  import ebl_pkg::*;
#(
    parameter int NF         = 33,
    parameter int BUS_SLOTS    = 1 << $bits(ebl_reg_unit_e),
    parameter int RING_W       = DB_W + 1,
    parameter int FIDX_W       = 6,
    parameter int POSTED_DEPTH = 16,
    parameter int PIDX_W       = 4,
    parameter int NP_DEPTH     = 16,
    parameter int NIDX_W       = 4,
    parameter int HOLD_LIMIT   = 256,
    parameter int AGE_W        = 9
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic           [        NF-1:0]               quiesce,
    input logic           [        NF-1:0]               flr_ack,
    input logic                                          hreq_ready,
    input logic                                          np_ready,
    input logic                                          cpl_valid,
    input logic                                          cpl_ready,
    input ebl_cpl_hdr_t                                  cpl_hdr,
    input logic                                          err_valid,
    input logic           [ERR_CODE_W-1:0]               err_code,
    input logic           [ BUS_SLOTS-1:0]               bus_req_valid,
    input logic                                          bus_answer_due,
    input logic                                          bus_answer,
    input logic                                          reg_wr_free,
    input logic                                          reg_wr_free_next,
    input logic                                          awvalid,
    input logic                                          awready,
    input logic           [ MM_ADDR_W-1:0]               awaddr,
    input logic           [   MM_ID_W-1:0]               awid,
    input logic                                          wvalid,
    input logic                                          wready,
    input logic           [ MM_STRB_W-1:0]               wstrb,
    input logic                                          arvalid,
    input logic                                          arready,
    input logic                                          bready,
    input logic                                          rready,
    input logic           [ MM_ADDR_W-1:0]               araddr,
    input logic           [   MM_ID_W-1:0]               arid,
    input logic                                          take_np,
    input logic                                          take_posted,
    input logic                                          queue_pop,
    input logic                                          win_write,
    input logic                                          win_write_taken,
    input ebl_hreq_kind_e                                head_kind,
    input ebl_region_e                                   head_region,
    input logic           [    FUNC_W-1:0]               head_func,
    input logic                                          head_oversize,
    input logic                                          head_poisoned,
    input logic                                          head_quiesced,
    input logic                                          head_be_zero,
    input logic                                          head_failed,
    input logic                                          err_load,
    input logic           [ERR_CODE_W-1:0]               err_load_code,
    input logic           [POSTED_DEPTH-1:0]             posted_head,
    input logic           [POSTED_DEPTH-1:0]             posted_can,
    input logic           [POSTED_DEPTH-1:0]             posted_stuck,
    input logic           [POSTED_DEPTH-1:0][FUNC_W-1:0] posted_func,
    input logic           [    PIDX_W-1:0]               posted_idx,
    input logic                                          hreq_valid,
    input logic           [    FUNC_W-1:0]               hreq_func,
    input ebl_hreq_kind_e                                hreq_kind,
    input logic                                          arrive_drop,
    input logic           [  NP_DEPTH-1:0]               np_head,
    input logic           [  NP_DEPTH-1:0]               np_can,
    input logic           [  NP_DEPTH-1:0]               np_next,
    input logic           [  NP_DEPTH-1:0]               np_held,
    input logic           [POSTED_DEPTH-1:0]             posted_next,
    input logic           [POSTED_DEPTH-1:0]             posted_held,
    input logic                                          pick_np,
    input logic                                          pick_posted,
    input logic           [    PIDX_W-1:0]               pick_posted_idx,
    input logic           [    NIDX_W-1:0]               pick_np_idx,
    input logic                                          held_valid,
    input logic                                          held_np,
    input logic           [  NP_DEPTH-1:0][  FUNC_W-1:0] np_func,
    input logic           [    NIDX_W-1:0]               np_idx,
    input logic                                          np_pop,
    input logic                                          posted_pop,
    input logic           [  NP_DEPTH-1:0]               np_answer_can,
    input logic                                          held_answer,
    input logic                                          take_answer,
    input logic                                          head_marked,
    input logic                                          np_pop_answer,
    input logic           [          NF:0]               np_mark,
    input logic           [  NP_DEPTH-1:0]               np_first,
    input logic           [  NP_DEPTH-1:0]               np_blocked,
    input logic           [  NP_DEPTH-1:0][   AGE_W-1:0] np_age,
    input logic                                          np_crowded,
    input logic                                          np_push,
    input logic           [    NIDX_W-1:0]               np_free_idx,
    input logic                                          cpl_load,
    input ebl_cpl_status_e                               cpl_status,
    input logic                                          reg_evt_valid,
    input logic                                          cpl_head_err,
    input logic                                          reg_rd_cpl,
    input logic                                          reg_rd_error,
    input logic                                          win_load,
    input logic                                          win_failed,
    input logic                                          cpl_free,
    input logic                                          db_store,
    input logic                                          db_second_store,
    input logic                                          reg_ans_raise,
    input logic                                          reg_job_evt,
    input logic           [        NF-1:0]               live_any,
    input logic                                          db_push,
    input logic           [        NF-1:0][  RING_W-1:0] db_ring_wr,
    input logic           [        NF-1:0][  RING_W-1:0] db_ring_rd,
    input logic                                          db_pop,
    input logic           [    FIDX_W-1:0]               db_pick,
    input logic           [        NF-1:0]               fwd_room
);

  // ==========================================================================
  // Ports in reset
  // ==========================================================================

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |=> !hreq_ready && !np_ready);

  a_master_reset :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !arvalid && !bready && !rready);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && !cpl_ready |=> cpl_valid && $stable(cpl_hdr));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && !awready |=> awvalid && $stable({awaddr, awid}));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && !wready |=> wvalid && $stable(wstrb));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && !arready |=> arvalid && $stable({araddr, arid}));

  a_one_bus :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bus_req_valid));

  // the answer stage holds the write its unit answers
  a_write_answer_paired :
  assert property (@(posedge clk) disable iff (!rst_n) bus_answer_due |-> bus_answer);

  a_write_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n) reg_wr_free |-> reg_wr_free_next);

  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> err_code != ERR_CODE_W'(ERR_NONE));

  // ==========================================================================
  // Ordering and doorbells
  // ==========================================================================

  for (genvar f = 0; f < NF; f++) begin : g_func
    // Doorbell ring bound
    a_db_ring_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      RING_W'(db_ring_wr[f] - db_ring_rd[f]) <= RING_W'(DOORBELLS));

    // A forward is picked only with room for its write, or to be dropped.
    a_db_pick_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      db_pop && (db_pick == FIDX_W'(f)) |-> fwd_room[f] || quiesce[f]);

    a_ack_quiesced :
    assert property (@(posedge clk) disable iff (!rst_n) flr_ack[f] |-> $past(quiesce[f]));

    a_no_live_quiesced :
    assert property (@(posedge clk) disable iff (!rst_n) quiesce[f] |=> !live_any[f]);
  end

  // ==========================================================================
  // Posted lists and dispatch
  // ==========================================================================

  // A picked request always leaves, so the pick never stalls the queue.
  a_posted_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) take_posted |-> queue_pop);

  a_np_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) take_np |-> queue_pop);

  a_one_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_np && take_posted));

  a_posted_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_posted |-> posted_can[posted_idx] && posted_head[posted_idx]);

  a_window_taken :
  assert property (@(posedge clk) disable iff (!rst_n) win_write |-> win_write_taken);

  // One source loads the error stage in a cycle.
  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({reg_evt_valid, cpl_head_err, win_load && win_failed}));

  // A finished register read takes the completion stage whole, so the
  // dispatcher loads neither a completion nor an event in its cycle.
  a_read_cpl_alone :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rd_cpl |-> !cpl_load && !err_load);

  // Every event offered to the stage reaches it.
  a_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_load || (reg_rd_cpl && reg_rd_error) |-> cpl_head_err);

  // Completion sources
  a_one_completion :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({reg_rd_cpl, cpl_load, win_load}));

  a_completion_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_rd_cpl || cpl_load || win_load |-> cpl_free);

  // The second DW of a doorbell write shares the store with the dispatcher.
  a_db_store_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(db_store && db_second_store));

  // A write answer and a write without a DW on the bus share the event register.
  a_reg_event_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(reg_ans_raise && reg_job_evt));

  // Posted requests of a function and the heads of the lists
  int heads_per_func  [NF+1];
  int stuck_per_func  [NF+1];

  always_comb begin
    for (int f = 0; f <= NF; f++) begin
      heads_per_func[f]  = 0;
      stuck_per_func[f]  = 0;
    end
    for (int e = 0; e < POSTED_DEPTH; e++) begin
      for (int f = 0; f <= NF; f++) begin
        if ((f == NF) ? (int'(posted_func[e]) >= NF) : (int'(posted_func[e]) == f)) begin
          heads_per_func[f] += int'(posted_head[e]);
          stuck_per_func[f] += int'(posted_stuck[e]);
        end
      end
    end
  end

  for (genvar f = 0; f <= NF; f++) begin : g_list
    a_one_head :
    assert property (@(posedge clk) disable iff (!rst_n) heads_per_func[f] <= 1);

    a_stuck_is_head :
    assert property (@(posedge clk) disable iff (!rst_n) stuck_per_func[f] <= heads_per_func[f]);
  end

  // Non-posted lists. A request leaves only from the head of its
  // function's list with no older posted request of its function left.
  int np_heads_per_func[NF+1];

  always_comb begin
    for (int f = 0; f <= NF; f++) begin
      np_heads_per_func[f] = 0;
    end
    for (int e = 0; e < NP_DEPTH; e++) begin
      for (int f = 0; f <= NF; f++) begin
        if ((f == NF) ? (int'(np_func[e]) >= NF) : (int'(np_func[e]) == f)) begin
          np_heads_per_func[f] += int'(np_head[e]);
        end
      end
    end
  end

  for (genvar f = 0; f <= NF; f++) begin : g_np_list
    a_np_one_head :
    assert property (@(posedge clk) disable iff (!rst_n) np_heads_per_func[f] <= 1);
  end

  for (genvar e = 0; e < NP_DEPTH; e++) begin : g_np_entry
    a_np_can_head :
    assert property (@(posedge clk) disable iff (!rst_n) np_can[e] |-> np_head[e] || np_next[e]);
  end

  a_np_take_head :
  assert property (@(posedge clk) disable iff (!rst_n) take_np |-> np_can[np_idx]);

  a_np_pop_taken :
  assert property (@(posedge clk) disable iff (!rst_n) np_pop |-> take_np || take_answer);

  // Pick stage. A held entry is never picked again, and an entry is
  // acted on only while it heads its list.
  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) !(pick_np && pick_posted));

  a_pick_posted_can :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_posted |-> posted_can[pick_posted_idx] && !posted_held[pick_posted_idx]);

  a_pick_np_can :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_np |-> (np_can[pick_np_idx] || np_answer_can[pick_np_idx]) && !np_held[pick_np_idx]);

  a_held_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pick_np || pick_posted) |=> held_valid && (held_np == $past(pick_np)));

  a_held_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pick_np || pick_posted) |=> !held_valid && (posted_held == '0) && (np_held == '0));

  a_held_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_valid && !held_np |-> $onehot(posted_held) && (np_held == '0));

  a_held_np :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_valid && held_np |-> $onehot(np_held) && (posted_held == '0));

  a_take_posted_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_posted |-> held_valid && !held_np && posted_held[posted_idx] && posted_head[posted_idx]);

  a_take_np_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_np |-> held_valid && held_np && np_held[np_idx] && np_head[np_idx]);

  a_next_not_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((posted_next & posted_head) == '0) && ((np_next & np_head) == '0));

  a_posted_pop_taken :
  assert property (@(posedge clk) disable iff (!rst_n) posted_pop |-> take_posted);

  // A stuck head is a window write waiting for room, never a register write.
  for (genvar e = 0; e < POSTED_DEPTH; e++) begin : g_entry
    a_stuck_not_can :
    assert property (@(posedge clk) disable iff (!rst_n) posted_stuck[e] |-> !posted_can[e]);
  end

  // Dropped window writes
  logic head_window;
  assign head_window = (head_kind == HREQ_MWR) && (head_region == REGION_WINDOW)
                       && !head_quiesced && !head_oversize && !head_poisoned && !head_be_zero;

  a_failed_write_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_posted && head_window && head_failed
    |-> queue_pop && !win_write && err_load && (err_load_code == ERR_CODE_W'(ERR_WIN_WR_TIMEOUT)));

  // Only posted requests are dropped on arrival.
  a_drop_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
    arrive_drop |-> hreq_valid && (hreq_kind != HREQ_MRD) && (hreq_kind != HREQ_NP_UR));

  // ==========================================================================
  // Hold limit of non-posted requests
  // ==========================================================================

  function automatic int list_of(input logic [FUNC_W-1:0] number);
    return (int'(number) < NF) ? int'(number) : NF;
  endfunction

  // The age of an entry restarts at its arrival and grows only while the
  // entry is its function's oldest, waits behind a posted request and the
  // store is crowded.
  for (genvar n = 0; n < NP_DEPTH; n++) begin : g_np_age
    a_age_restart :
    assert property (@(posedge clk) disable iff (!rst_n)
      np_push && (np_free_idx == NIDX_W'(n)) |=> np_age[n] == '0);

    a_age_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(np_push && (np_free_idx == NIDX_W'(n))) ##1 (np_age[n] != $past(np_age[n]))
      |-> $past(np_first[n] && np_blocked[n] && np_crowded)
          && (np_age[n] == AGE_W'($past(np_age[n]) + 1)));

    a_age_bound :
    assert property (@(posedge clk) disable iff (!rst_n) np_age[n] <= AGE_W'(HOLD_LIMIT));
  end

  // A mark is set only once the function's oldest request has waited the
  // whole limit, and clears only when a request of the function leaves the
  // normal way or at the function's reset.
  logic [NF:0] aged_list;
  logic [NF:0] normal_pop_list;

  always_comb begin
    aged_list       = '0;
    normal_pop_list = '0;
    for (int n = 0; n < NP_DEPTH; n++) begin
      if (np_first[n] && (np_age[n] == AGE_W'(HOLD_LIMIT))) begin
        aged_list[list_of(np_func[n])] = 1'b1;
      end
    end
    if (np_pop && !np_pop_answer) begin
      normal_pop_list[list_of(np_func[np_idx])] = 1'b1;
    end
  end

  for (genvar l = 0; l <= NF; l++) begin : g_np_mark
    logic reset_of;
    if (l < NF) begin : g_func
      assign reset_of = quiesce[l];
    end else begin : g_none
      assign reset_of = 1'b0;
    end

    a_mark_after_wait :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(np_mark[l]) |-> aged_list[l]);

    a_mark_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
      normal_pop_list[l] || reset_of |=> !np_mark[l]);

    a_mark_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      $fell(np_mark[l]) |-> $past(normal_pop_list[l] || reset_of));
  end

  // An answer takes exactly the oldest waiting request of a marked function
  // and sends one completion for it, or drops it in the function's reset.
  a_answer_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_answer |-> head_marked && np_mark[list_of(np_func[np_idx])] && np_first[np_idx]
                    && np_blocked[np_idx]);

  a_answer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_answer |-> held_valid && held_np && held_answer && np_held[np_idx]);

  a_answer_alone :
  assert property (@(posedge clk) disable iff (!rst_n) take_answer |-> !take_np && !take_posted);

  a_answer_pops :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_answer |-> queue_pop && np_pop && np_pop_answer);

  a_answer_np :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_answer |-> (head_kind == HREQ_MRD) || (head_kind == HREQ_NP_UR));

  a_answer_cpl :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_answer && !(head_quiesced && (head_region != REGION_NONE)) |-> cpl_load && err_load);

  a_answer_ca :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_answer && !head_quiesced && (head_kind == HREQ_MRD) && (head_region != REGION_NONE)
    |-> (cpl_status == CPL_CA) && (err_load_code == ERR_CODE_W'(ERR_CA_SENT)));

  a_answer_not_normal :
  assert property (@(posedge clk) disable iff (!rst_n) (np_can & np_answer_can) == '0);

  a_answer_pop_flag :
  assert property (@(posedge clk) disable iff (!rst_n) np_pop_answer |-> take_answer);

  logic unused;
  assign unused = ^{db_push, head_func, hreq_func};

endmodule

bind ebl_mmio ebl_mmio_chk #(
    .NF          (NF),
    .FIDX_W      (FIDX_W),
    .POSTED_DEPTH(POSTED_DEPTH),
    .PIDX_W      (PIDX_W),
    .NP_DEPTH    (NP_DEPTH),
    .NIDX_W      (NIDX_W),
    .HOLD_LIMIT  (HOLD_LIMIT),
    .AGE_W       ($clog2(HOLD_LIMIT + 1))
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .quiesce      (func.quiesce),
    .flr_ack      (flr_ack),
    .hreq_ready   (hreq.ready),
    .np_ready     (hreq.np_ready),
    .cpl_valid    (cpl.valid),
    .cpl_ready    (cpl.ready),
    .cpl_hdr      (cpl.hdr),
    .err_valid    (err.valid),
    .err_code     (err.code),
    .bus_req_valid(u_reg.req_valid_q),
    .bus_answer_due  (u_reg.ans_valid),
    .bus_answer      (u_reg.bus_rsp[u_reg.ans_owner]),
    .reg_wr_free     (reg_wr_free),
    .reg_wr_free_next(reg_wr_free_next),
    .awvalid      (axi.awvalid),
    .awready      (axi.awready),
    .awaddr       (axi.awaddr),
    .awid         (axi.awid),
    .wvalid       (axi.wvalid),
    .wready       (axi.wready),
    .wstrb        (axi.wstrb),
    .arvalid      (axi.arvalid),
    .arready      (axi.arready),
    .bready       (axi.bready),
    .rready       (axi.rready),
    .araddr       (axi.araddr),
    .arid         (axi.arid),
    .take_np         (take_np),
    .take_posted     (take_posted),
    .queue_pop       (queue_pop),
    .win_write       (win_write),
    .win_write_taken (win_write_taken),
    .head_kind       (head.kind),
    .head_region     (head.region),
    .head_func       (head.func),
    .head_oversize   (head.oversize),
    .head_poisoned   (head.poisoned),
    .head_quiesced   (head_quiesced),
    .head_be_zero    (head_be_zero),
    .head_failed     (head_wr_failed),
    .err_load        (err_load),
    .err_load_code   (err_code),
    .posted_head     (posted_head),
    .posted_can      (posted_can),
    .posted_stuck    (posted_stuck),
    .posted_func     (posted_func),
    .posted_idx      (posted_idx),
    .hreq_valid      (hreq.valid),
    .hreq_func       (hreq.func),
    .hreq_kind       (hreq.kind),
    .arrive_drop     (arrive_drop),
    .np_head         (np_head),
    .np_can          (np_can),
    .np_next         (np_next),
    .np_held         (np_held),
    .posted_next     (posted_next),
    .posted_held     (posted_held),
    .pick_np         (pick_np),
    .pick_posted     (pick_posted),
    .pick_posted_idx (pick_posted_idx),
    .pick_np_idx     (pick_np_idx),
    .held_valid      (held_valid),
    .held_np         (held_np),
    .posted_pop      (posted_pop),
    .np_func         (np_func),
    .np_idx          (np_idx),
    .np_pop          (np_pop),
    .np_answer_can   (np_answer_can),
    .held_answer     (held_answer),
    .take_answer     (take_answer),
    .head_marked     (head_marked),
    .np_pop_answer   (np_pop_answer),
    .np_mark         (np_mark),
    .np_first        (u_queue.np_first),
    .np_blocked      (u_queue.np_blocked),
    .np_age          (u_queue.np_age),
    .np_crowded      (u_queue.np_crowded),
    .np_push         (u_queue.np_push),
    .np_free_idx     (u_queue.np_free_idx),
    .cpl_load        (cpl_load),
    .cpl_status      (cpl_status),
    .reg_evt_valid   (reg_evt_valid),
    .cpl_head_err    (cpl_head_err),
    .reg_rd_cpl      (reg_rd_cpl),
    .reg_rd_error    (reg_rd_error),
    .win_load        (win_load),
    .win_failed      (win_out_failed),
    .cpl_free        (cpl_free),
    .db_store        (db_store),
    .db_second_store (db_second_store),
    .reg_ans_raise   (u_reg.ans_raise),
    .reg_job_evt     (u_reg.job_evt),
    .live_any     (live_any),
    .db_push      (u_db.push),
    .db_ring_wr   (u_db.ring_wr),
    .db_ring_rd   (u_db.ring_rd),
    .db_pop       (u_db.pop),
    .db_pick      (u_db.pick_idx),
    .fwd_room     (fwd_room)
);

// ============================================================================
// Register bus of every unit
// ============================================================================

bind ebl_mmio_reg ebl_reg_bus_chk u_err_bus_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(reg_err.req_valid),
    .req_ready(reg_err.req_ready),
    .req_write(reg_err.req_write),
    .req_func (reg_err.req_func),
    .req_addr (reg_err.req_addr),
    .req_wdata(reg_err.req_wdata),
    .req_be   (reg_err.req_be),
    .rsp_valid(reg_err.rsp_valid)
);

bind ebl_mmio_reg ebl_reg_bus_chk u_dma_bus_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(reg_dma.req_valid),
    .req_ready(reg_dma.req_ready),
    .req_write(reg_dma.req_write),
    .req_func (reg_dma.req_func),
    .req_addr (reg_dma.req_addr),
    .req_wdata(reg_dma.req_wdata),
    .req_be   (reg_dma.req_be),
    .rsp_valid(reg_dma.rsp_valid)
);

bind ebl_mmio_reg ebl_reg_bus_chk u_walk_bus_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(reg_walk.req_valid),
    .req_ready(reg_walk.req_ready),
    .req_write(reg_walk.req_write),
    .req_func (reg_walk.req_func),
    .req_addr (reg_walk.req_addr),
    .req_wdata(reg_walk.req_wdata),
    .req_be   (reg_walk.req_be),
    .rsp_valid(reg_walk.rsp_valid)
);

bind ebl_mmio_reg ebl_reg_bus_chk u_inval_bus_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(reg_inval.req_valid),
    .req_ready(reg_inval.req_ready),
    .req_write(reg_inval.req_write),
    .req_func (reg_inval.req_func),
    .req_addr (reg_inval.req_addr),
    .req_wdata(reg_inval.req_wdata),
    .req_be   (reg_inval.req_be),
    .rsp_valid(reg_inval.rsp_valid)
);

bind ebl_mmio_reg ebl_reg_bus_chk u_tx_bus_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(reg_tx.req_valid),
    .req_ready(reg_tx.req_ready),
    .req_write(reg_tx.req_write),
    .req_func (reg_tx.req_func),
    .req_addr (reg_tx.req_addr),
    .req_wdata(reg_tx.req_wdata),
    .req_be   (reg_tx.req_be),
    .rsp_valid(reg_tx.rsp_valid)
);

bind ebl_mmio_reg ebl_reg_bus_chk u_msix_bus_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(reg_msix.req_valid),
    .req_ready(reg_msix.req_ready),
    .req_write(reg_msix.req_write),
    .req_func (reg_msix.req_func),
    .req_addr (reg_msix.req_addr),
    .req_wdata(reg_msix.req_wdata),
    .req_be   (reg_msix.req_be),
    .rsp_valid(reg_msix.rsp_valid)
);
