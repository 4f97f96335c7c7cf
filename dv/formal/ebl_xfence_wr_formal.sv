// ============================================================================
// ebl_xfence_wr_formal.sv : proof harness of the write count release
// ============================================================================

module ebl_xfence_wr_formal
  import ebl_pkg::*;
#(
    parameter int NF       = 2,
    parameter int DESC_D_W = 84,
    parameter int XRES_W   = 45,
    parameter int WINFO_W  = 24
) (
    input logic clk,
    input logic rst_n,

    input logic [        NF-1:0]      bme,
    input logic [        NF-1:0]      quiesce,
    input logic [        NF-1:0][2:0] mps,
    input logic [TICK_CNT_W-1:0]      tick_count,
    input logic                       tick_step,

    input logic                  pick_valid,
    input logic [    FUNC_W-1:0] pick_func,
    input logic                  pick_err,
    input logic                  pick_xdone,
    input logic [TICK_CNT_W-1:0] pick_stamp,
    input logic                  pick_epoch,
    input logic                  pick_counted,
    input logic [  DESC_D_W-1:0] pick_data,
    input logic [    XRES_W-1:0] pick_xres,
    input logic [   WINFO_W-1:0] pick_winfo,

    input logic                            gnt,
    input logic [FUNC_W-1:0]               gnt_func,
    input logic                            req_ready,
    input logic                            data_ready,
    input logic [  SEGS-1:0]               done,
    input logic [  SEGS-1:0]               done_lost,
    input logic [  SEGS-1:0][COOKIE_W-1:0] done_free,

    input logic                               rd_grant,
    input logic [DMA_DATA_W-1:0]              rd_data,
    input logic [    WLINES-1:0][WLINE_W-1:0] line_next,
    input logic                               reject_valid,
    input logic [  DMA_ID_W-1:0]              reject_id,
    input logic                               bready,
    input logic                               fault_ack
);

  // ==========================================================================
  // Unit
  // ==========================================================================

  typedef struct packed {
    logic                last;
    logic                epoch;
    logic [FUNC_W-1:0]   func;
    logic [DMA_ID_W-1:0] id;
  } cookie_t;

  logic       [      NF-1:0]             wr_idle;
  logic       [      NF-1:0]             wr_busy;
  logic       [      NF-1:0]             rdy;
  logic                                  req_valid;
  logic       [  FUNC_W-1:0]             req_func;
  logic       [    PA_W-1:0]             req_addr;
  logic       [   LEN_W-1:0]             req_len;
  logic       [         3:0]             req_first_be;
  logic       [         3:0]             req_last_be;
  logic                                  req_ns;
  logic       [COOKIE_W-1:0]             req_cookie;
  logic                                  data_valid;
  logic       [  BEAT_W-1:0]             data;
  logic                                  data_last;
  cookie_t    [    SEGS-1:0]             done_ck;
  logic                                  rd_en;
  logic       [ WLINE_W-1:0]             rd_line;
  logic                                  lfree_valid;
  logic       [ WLINE_W-1:0]             lfree_line;
  logic       [  FUNC_W-1:0]             lfree_func;
  logic                                  reject_ready;
  logic                                  bvalid;
  logic       [DMA_ID_W-1:0]             bid;
  logic       [         1:0]             bresp;
  logic                                  bdone_valid;
  logic       [DMA_ID_W-1:0]             bdone_id;
  logic                                  bdone_reject;
  logic                                  fault_valid;
  logic       [  FUNC_W-1:0]             fault_func;
  logic       [ PASID_W-1:0]             fault_pasid;
  logic       [    VA_W-1:0]             fault_va;
  ebl_fault_e                            fault_code;
  logic       [      NF-1:0][      15:0] wr_retired;
  logic       [         2:0]             fence_dec;
  logic       [         2:0][FUNC_W-1:0] fence_func;
  logic       [         2:0]             fence_epoch;

  ebl_dma_wr #(
      .NF      (NF),
      .DESC_D_W(DESC_D_W),
      .XRES_W  (XRES_W),
      .WINFO_W (WINFO_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .bme         (bme),
      .quiesce     (quiesce),
      .mps         (mps),
      .tick_count  (tick_count),
      .tick_step   (tick_step),
      .pick_valid  (pick_valid),
      .pick_func   (pick_func),
      .pick_err    (pick_err),
      .pick_xdone  (pick_xdone),
      .pick_stamp  (pick_stamp),
      .pick_epoch  (pick_epoch),
      .pick_counted(pick_counted),
      .pick_data   (pick_data),
      .pick_xres   (pick_xres),
      .pick_winfo  (pick_winfo),
      .wr_idle     (wr_idle),
      .wr_busy     (wr_busy),
      .rdy         (rdy),
      .gnt         (gnt),
      .gnt_func    (gnt_func),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req_func    (req_func),
      .req_addr    (req_addr),
      .req_len     (req_len),
      .req_first_be(req_first_be),
      .req_last_be (req_last_be),
      .req_ns      (req_ns),
      .req_cookie  (req_cookie),
      .data_valid  (data_valid),
      .data_ready  (data_ready),
      .data        (data),
      .data_last   (data_last),
      .done        (done),
      .done_lost   (done_lost),
      .done_cookie (done_ck),
      .rd_en       (rd_en),
      .rd_line     (rd_line),
      .rd_grant    (rd_grant),
      .rd_data     (rd_data),
      .line_next   (line_next),
      .lfree_valid (lfree_valid),
      .lfree_line  (lfree_line),
      .lfree_func  (lfree_func),
      .reject_valid(reject_valid),
      .reject_ready(reject_ready),
      .reject_id   (reject_id),
      .bvalid      (bvalid),
      .bready      (bready),
      .bid         (bid),
      .bresp       (bresp),
      .bdone_valid (bdone_valid),
      .bdone_id    (bdone_id),
      .bdone_reject(bdone_reject),
      .fault_valid (fault_valid),
      .fault_ack   (fault_ack),
      .fault_func  (fault_func),
      .fault_pasid (fault_pasid),
      .fault_va    (fault_va),
      .fault_code  (fault_code),
      .wr_retired  (wr_retired),
      .fence_dec   (fence_dec),
      .fence_func  (fence_func),
      .fence_epoch (fence_epoch)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Witness write
  // ==========================================================================

  // The engine carries the write ID without looking at it, so the witness is
  // the one write picked with ID WITNESS_ID, and no other write has it.
  localparam logic [DMA_ID_W-1:0] WITNESS_ID = DMA_ID_W'('ha5);
  localparam int CNT_W = 8;
  localparam int OUT_MAX = 128;
  localparam int WR_MODE_IDLE = 0;
  localparam int WR_MODE_SEND = 1;
  localparam int WR_MODE_SLVERR = 2;

  logic                            w_seen;
  logic                            w_phase;
  logic    [FUNC_W-1:0]            w_func;
  logic                            w_epoch;
  logic    [ CNT_W-1:0]            w_granted;
  logic    [ CNT_W-1:0]            w_accepted;
  logic    [ CNT_W-1:0]            w_done;
  logic    [ CNT_W-1:0]            w_last_index;
  logic                            w_last_seen;
  logic    [ CNT_W-1:0]            w_ahead;
  logic                            w_released;

  logic    [    NF-1:0][CNT_W-1:0] granted;
  logic    [    NF-1:0][CNT_W-1:0] outstanding;
  logic    [   CNT_W:0]            waiting;

  logic                            w_pick;
  logic                            w_grant;
  logic                            w_accept;
  cookie_t                         accept_ck;
  logic    [  SEGS-1:0]            w_done_now;
  logic    [  SEGS-1:0]            ahead_done_now;
  logic    [ CNT_W-1:0]            ahead_left;
  logic    [ CNT_W-1:0]            w_done_next;
  logic                            w_release_done;
  logic                            w_release_slv;

  logic    [ CNT_W-1:0]            pick_dones;

  always_comb begin
    pick_dones = '0;
    for (int s = 0; s < SEGS; s++) begin
      if (done[s] && done_free[s][DMA_ID_W+FUNC_W-1:DMA_ID_W] == pick_func) begin
        pick_dones = pick_dones + 1'b1;
      end
    end
  end

  assign accept_ck = cookie_t'(req_cookie);
  assign w_pick    = pick_valid && pick_data[DMA_ID_W-1:0] == WITNESS_ID;
  assign w_grant   = w_phase && gnt && gnt_func == w_func;
  assign w_accept  = req_valid && req_ready && accept_ck.id == WITNESS_ID;

  // Dones of a function come in acceptance order, lane 0 first. Those of the
  // witness's function go to the older writes ahead of it first.
  always_comb begin
    ahead_left  = w_ahead;
    w_done_next = w_done;
    for (int s = 0; s < SEGS; s++) begin
      ahead_done_now[s] = 1'b0;
      w_done_now[s]     = 1'b0;
      if (done[s] && w_seen && done_free[s][DMA_ID_W+FUNC_W-1:DMA_ID_W] == w_func) begin
        if (ahead_left != '0) begin
          ahead_done_now[s] = 1'b1;
          ahead_left        = ahead_left - 1'b1;
        end else if (w_done_next != w_accepted) begin
          w_done_now[s] = 1'b1;
          w_done_next   = w_done_next + 1'b1;
        end
      end
    end
  end

  // the cookie of a witness TLP is the one it was accepted with
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      done_ck[s] = cookie_t'(done_free[s]);
      if (w_done_now[s]) begin
        done_ck[s].id = WITNESS_ID;
        done_ck[s].epoch = w_epoch;
        done_ck[s].last = w_last_seen && (w_done + CNT_W'(s != 0 && w_done_now[0])) == w_last_index;
      end
    end
  end

  // ==========================================================================
  // Contracts of the neighbours
  // ==========================================================================

  logic              gnt_q;
  logic [    NF-1:0] wr_idle_q;
  logic              pick_q;
  logic [FUNC_W-1:0] pick_func_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gnt_q     <= 1'b0;
      wr_idle_q <= '0;
      pick_q    <= 1'b0;
    end else begin
      gnt_q     <= gnt;
      wr_idle_q <= wr_idle;
      pick_q    <= pick_valid;
    end
    pick_func_q <= pick_func;
  end

  always_comb begin
    waiting = '0;
    for (int f = 0; f < NF; f++) begin
      waiting = waiting + (CNT_W + 1)'(granted[f]);
    end
  end

  always_comb begin
    if (rst_n && started) begin
      // descriptors: a head is taken for a function that is idle in that
      // cycle and reaches the engine in the next, which gets no other head
      // of that function meanwhile, and one whose translation hit is counted
      assume (!pick_valid || (int'(pick_func) < NF && wr_idle_q[pick_func] &&
                              !(pick_q && pick_func_q == pick_func)));
      assume (!pick_valid || !pick_xdone || pick_xres[3:0] != 4'(FLT_NONE) || pick_counted);
      assume (!(w_pick && w_seen));

      // transmit arbiter: grants hit ready functions, never twice in a row,
      // and at most GNT_DEPTH grants wait for their request
      assume (!gnt || (int'(gnt_func) < NF && rdy[gnt_func] && !gnt_q));
      assume (int'(waiting) <= GNT_DEPTH);

      // controller: a done answers an accepted TLP of its function, and
      // fewer than OUT_MAX of a function wait for theirs
      for (int f = 0; f < NF; f++) begin
        assume (int'(outstanding[f]) < OUT_MAX);
      end
      for (int s = 0; s < SEGS; s++) begin
        logic [FUNC_W-1:0] func;
        int                earlier;
        func = done_free[s][DMA_ID_W+FUNC_W-1:DMA_ID_W];
        earlier = 0;
        for (int t = 0; t < s; t++) begin
          if (done[t] && done_free[t][DMA_ID_W+FUNC_W-1:DMA_ID_W] == func) begin
            earlier++;
          end
        end
        if (done[s]) begin
          assume (int'(func) < NF && int'(outstanding[func]) > earlier);
          assume (w_done_now[s] || done_free[s][DMA_ID_W-1:0] != WITNESS_ID);
        end
      end
    end
  end

  // ==========================================================================
  // Counts of TLPs
  // ==========================================================================

  always_ff @(posedge clk) begin
    for (int f = 0; f < NF; f++) begin
      if (!rst_n) begin
        granted[f]     <= '0;
        outstanding[f] <= '0;
      end else begin
        logic [CNT_W-1:0] gnext;
        logic [CNT_W-1:0] onext;
        gnext = granted[f];
        onext = outstanding[f];
        if (gnt && gnt_func == FUNC_W'(f)) begin
          gnext = gnext + 1'b1;
        end
        if (req_valid && req_ready && req_func == FUNC_W'(f)) begin
          gnext = gnext - 1'b1;
          onext = onext + 1'b1;
        end
        for (int s = 0; s < SEGS; s++) begin
          if (done[s] && done_ck[s].func == FUNC_W'(f)) begin
            onext = onext - 1'b1;
          end
        end
        granted[f]     <= gnext;
        outstanding[f] <= onext;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_seen      <= 1'b0;
      w_phase     <= 1'b0;
      w_released  <= 1'b0;
      w_last_seen <= 1'b0;
      w_granted   <= '0;
      w_accepted  <= '0;
      w_done      <= '0;
      w_ahead     <= '0;
    end else if (w_pick) begin
      w_seen      <= 1'b1;
      w_phase     <= 1'b1;
      w_func      <= pick_func;
      w_epoch     <= pick_epoch;
      w_granted   <= '0;
      w_accepted  <= '0;
      w_done      <= '0;
      w_last_seen <= 1'b0;
      // older TLPs of the function, accepted or still waiting, are ahead
      w_ahead     <= outstanding[pick_func] + granted[pick_func] - pick_dones;
    end else if (w_seen) begin
      if (w_phase && int'(dut.mode[w_func]) == WR_MODE_IDLE) begin
        w_phase <= 1'b0;
      end
      if (w_grant) begin
        w_granted <= w_granted + 1'b1;
      end
      if (w_accept) begin
        w_accepted <= w_accepted + 1'b1;
        if (accept_ck.last && !w_last_seen) begin
          w_last_seen  <= 1'b1;
          w_last_index <= w_accepted;
        end
      end
      w_ahead <= ahead_left;
      w_done  <= w_done_next;
      if (w_release_done || w_release_slv) begin
        w_released <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // releases of the witness's count
  always_comb begin
    w_release_done = 1'b0;
    for (int s = 0; s < SEGS; s++) begin
      if (w_done_now[s] && done_ck[s].last) begin
        w_release_done = 1'b1;
      end
    end
    w_release_slv = w_seen && w_phase && dut.slv_take && dut.slv_func == w_func;
  end

  // every TLP of the witness carries its function and epoch
  witness_cookie :
  assert property (@(posedge clk) !(rst_n && started && w_accept)
      || (w_seen && req_func == w_func && accept_ck.func == w_func && accept_ck.epoch == w_epoch));

  // the TLP marked last is the final one, with no other TLP still to come
  witness_last_final :
  assert property (@(posedge clk) !(rst_n && started && w_accept && accept_ck.last)
      || (!w_phase && w_granted == w_accepted + 1'b1));

  // a write cut off releases its count only when none of its TLPs is still
  // to be taken by the controller, under the epoch it was picked with
  witness_cut_waits :
  assert property (@(posedge clk) !(rst_n && started && w_release_slv)
      || (w_granted == w_done && fence_epoch[2] == w_epoch));

  // the count is released once, and no TLP of the write is taken after it
  witness_once :
  assert property (@(posedge clk) !(rst_n && started && w_released)
      || !(w_release_done || w_release_slv || w_accept || w_done_now != '0));

  // ==========================================================================
  // Helper invariants
  // ==========================================================================

  // requests granted and not yet taken, oldest first: the request FIFO, then
  // the grant stage
  localparam int SEQ_N = GNT_DEPTH + 1;
  localparam int MREQ_W = FUNC_W + PA_W + LEN_W + 8 + 1 + COOKIE_W;

  logic    [SEQ_N-1:0]             seq_valid;
  logic    [SEQ_N-1:0][FUNC_W-1:0] seq_func;
  cookie_t [SEQ_N-1:0]             seq_ck;
  logic    [SEQ_N-1:0]             seq_w;

  always_comb begin
    for (int k = 0; k < GNT_DEPTH; k++) begin
      logic [MREQ_W-1:0] entry;
      entry        = dut.u_req_fifo.entries[2'(dut.u_req_fifo.rd_ptr+2'(k))];
      seq_valid[k] = k < int'(dut.u_req_fifo.count);
      seq_func[k]  = entry[MREQ_W-1-:FUNC_W];
      seq_ck[k]    = cookie_t'(entry[COOKIE_W-1:0]);
    end
    seq_valid[GNT_DEPTH] = dut.g1_valid;
    seq_func[GNT_DEPTH]  = dut.g1_func;
    seq_ck[GNT_DEPTH]    = cookie_t'(dut.g1_cookie);
    for (int k = 0; k < SEQ_N; k++) begin
      seq_w[k] = seq_valid[k] && seq_ck[k].id == WITNESS_ID;
    end
  end

  logic [   NF-1:0][CNT_W-1:0] seq_count;
  logic [CNT_W-1:0]            seq_w_count;
  logic [CNT_W-1:0]            seq_older;
  logic                        seq_bad;

  always_comb begin
    logic w_after;
    seq_count   = '0;
    seq_w_count = '0;
    seq_older   = '0;
    seq_bad     = 1'b0;
    for (int k = 0; k < SEQ_N; k++) begin
      if (seq_valid[k]) begin
        for (int f = 0; f < NF; f++) begin
          if (seq_func[k] == FUNC_W'(f)) begin
            seq_count[f] = seq_count[f] + 1'b1;
          end
        end
        if (int'(seq_func[k]) >= NF || seq_ck[k].func != seq_func[k]) begin
          seq_bad = 1'b1;
        end
      end
      if (seq_w[k]) begin
        seq_w_count = seq_w_count + 1'b1;
        if (!w_seen || seq_ck[k].func != w_func || seq_ck[k].epoch != w_epoch) begin
          seq_bad = 1'b1;
        end
      end
    end

    // older requests of the witness's function come before its own, and
    // newer ones only once it has been granted in full
    for (int k = 0; k < SEQ_N; k++) begin
      w_after = 1'b0;
      for (int j = k + 1; j < SEQ_N; j++) begin
        w_after = w_after || seq_w[j];
      end
      if (seq_valid[k] && !seq_w[k] && seq_func[k] == w_func && w_seen) begin
        if (w_phase || w_after) begin
          seq_older = seq_older + 1'b1;
        end
      end
      if (seq_w[k] && seq_ck[k].last && w_after) begin
        seq_bad = 1'b1;
      end
      if (seq_valid[k] && !seq_w[k] && seq_func[k] == w_func && w_seen && (w_phase || w_after)) begin
        for (int j = 0; j < k; j++) begin
          if (seq_w[j]) begin
            seq_bad = 1'b1;
          end
        end
      end
    end
  end

  logic w_last_queued;
  logic w_last_in_fifo;

  always_comb begin
    w_last_queued  = 1'b0;
    w_last_in_fifo = 1'b0;
    for (int k = 0; k < SEQ_N; k++) begin
      if (seq_w[k] && seq_ck[k].last) begin
        w_last_queued = 1'b1;
        if (k < GNT_DEPTH) begin
          w_last_in_fifo = 1'b1;
        end
      end
    end
  end

  for (genvar f = 0; f < NF; f++) begin : g_func
    witness_id_owned :
    assert property (@(posedge clk) !(rst_n && started && int'(dut.mode[f]) != WR_MODE_IDLE
        && dut.wid[f] == WITNESS_ID) || (w_phase && w_func == FUNC_W'(f)));

    requests_counted :
    assert property (@(posedge clk) !(rst_n && started)
        || (seq_count[f] == granted[f] && dut.mwr_out[f] == granted[f] + outstanding[f]));
  end

  request_fifo_pointers :
  assert property (@(posedge clk) !(rst_n && started)
      || (int'(dut.u_req_fifo.count) <= GNT_DEPTH
          && dut.u_req_fifo.wr_ptr == 2'(dut.u_req_fifo.rd_ptr + 2'(dut.u_req_fifo.count))));

  requests_well_formed :
  assert property (@(posedge clk) !(rst_n && started && seq_bad));

  witness_basic :
  assert property (@(posedge clk) !(rst_n && started)
      || ((!w_phase || w_seen) && (!w_released || w_seen) && (!w_last_seen || w_seen)
          && (!w_seen || int'(w_func) < NF)
          && (w_seen || (w_granted == '0 && w_accepted == '0 && w_done == '0 && w_ahead == '0))));

  // a write has at most 64 TLPs, which keeps the counts from wrapping
  witness_bounded :
  assert property (@(posedge clk) !(rst_n && started)
      || (int'(w_granted) <= 64 && (!(w_phase && int'(dut.mode[w_func]) == WR_MODE_SEND)
          || int'(w_granted) + int'(dut.mwr_left[w_func]) <= 64)));

  witness_counted :
  assert property (@(posedge clk) !(rst_n && started)
      || (seq_w_count == w_granted - w_accepted && w_accepted <= w_granted
          && w_done <= w_accepted));

  witness_state :
  assert property (@(posedge clk) !(rst_n && started && w_phase)
      || (dut.wid[w_func] == WITNESS_ID && dut.epoch[w_func] == w_epoch && !w_last_seen
          && !w_last_in_fifo
          && (int'(dut.mode[w_func]) != WR_MODE_IDLE || w_released
              || (dut.g1_valid && dut.g1_func == w_func && w_last_queued))
          && (int'(dut.mode[w_func]) != WR_MODE_SLVERR || !w_last_queued)));

  witness_tail :
  assert property (@(posedge clk) !(rst_n && started && w_last_seen)
      || (!w_phase && w_granted == w_accepted && !w_last_queued
          && w_last_index == w_accepted - 1'b1 && (w_released || w_done <= w_last_index)));

  witness_gone :
  assert property (@(posedge clk) !(rst_n && started && w_released)
      || (w_granted == w_done && !w_last_queued
          && (!w_phase || int'(dut.mode[w_func]) == WR_MODE_IDLE)));

  // outstanding TLPs of the witness's function: the older ones ahead of it,
  // its own, and newer ones only once all of its own were taken
  logic [CNT_W+1:0] newer_out;

  assign newer_out = (CNT_W + 2)'(outstanding[w_func]) + (CNT_W + 2)'(seq_older)
      - (CNT_W + 2)'(w_ahead) - (CNT_W + 2)'(w_accepted - w_done);

  witness_ahead :
  assert property (@(posedge clk) !(rst_n && started && w_seen)
      || (w_ahead >= seq_older && !newer_out[CNT_W+1]
          && (newer_out == '0 || (!w_phase && w_granted == w_accepted))
          && (w_accepted == '0 || seq_older == '0)));

  // ==========================================================================
  // Cover
  // ==========================================================================

  // reached: the witness's count released at the done of its second TLP
  witness_released :
  cover property (@(posedge clk) rst_n && started && w_release_done && w_done != '0);

endmodule
