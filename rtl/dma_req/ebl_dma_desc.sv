// ============================================================================
// ebl_dma_desc.sv : descriptor pool, function queues and head pick
// ============================================================================

module ebl_dma_desc
  import ebl_pkg::*;
#(
    parameter int NF         = 33,
    parameter int DESC_D_W   = 84,
    parameter int XRES_W     = 45,
    parameter int WINFO_W    = 24,
    parameter int NUM_DESCS  = DESC_NUM,
    parameter int DESC_IDX_W = (NUM_DESCS > 1) ? $clog2(NUM_DESCS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [        NF-1:0] bme,
    input logic [        NF-1:0] quiesce,
    input logic [TICK_CNT_W-1:0] tick_count,

    // allocation and acceptance
    output logic                                    desc_found,
    output logic [DESC_IDX_W-1:0]                   desc_index,
    input  logic                                    desc_alloc,
    input  logic [    FUNC_W-1:0]                   desc_alloc_func,
    output logic [        NF-1:0][DESC_COUNT_W-1:0] desc_used,
    input  logic                                    acc_valid,
    input  logic [DESC_IDX_W-1:0]                   acc_desc,
    input  logic [    FUNC_W-1:0]                   acc_func,
    input  logic                                    acc_write,
    input  logic                                    acc_err,
    input  logic [TICK_CNT_W-1:0]                   acc_stamp,
    input  logic [  DESC_D_W-1:0]                   acc_data,

    // translation results
    input  logic [XLATE_LANES-1:0]                 res_valid,
    input  logic [XLATE_LANES-1:0][DESC_IDX_W-1:0] res_desc,
    input  logic [XLATE_LANES-1:0]                 res_hit,
    input  logic [XLATE_LANES-1:0]                 res_epoch,
    input  logic [XLATE_LANES-1:0][    XRES_W-1:0] res_data,
    input  logic [  NUM_DESCS-1:0]                 x_done,
    input  logic [  NUM_DESCS-1:0]                 x_idle,
    output logic [XLATE_LANES-1:0]                 fence_inc,
    output logic [XLATE_LANES-1:0][    FUNC_W-1:0] fence_inc_func,

    // write data complete
    input logic                  dd_valid,
    input logic [DESC_IDX_W-1:0] dd_desc,
    input logic [   WINFO_W-1:0] dd_info,

    // descriptors leaving their queue
    output logic [1:0]                 ret_valid,
    output logic [1:0][DESC_IDX_W-1:0] ret_desc,

    // Read head
    input  logic              rd_engine_free,
    input  logic              rd_pop,
    input  logic              rd_return,
    input  logic              rd_yield,
    input  logic [FUNC_W-1:0] rd_done_func,
    input  logic [    NF-1:0] rd_unblock,
    output logic              rd_pick_valid,
    output logic              rd_urgent_wait,

    // Write head
    input  logic [NF-1:0] wr_idle,
    output logic          wr_pick_valid,

    // Picked head
    output logic [    FUNC_W-1:0] pick_func,
    output logic                  pick_err,
    output logic                  pick_xdone,
    output logic [TICK_CNT_W-1:0] pick_stamp,
    output logic                  pick_epoch,
    output logic                  pick_counted,
    output logic [  DESC_D_W-1:0] pick_data,
    output logic [    XRES_W-1:0] pick_xres,
    output logic [   WINFO_W-1:0] pick_winfo,

    output logic [NF-1:0] queues_empty
);

  localparam int FIDX_W = (NF > 1) ? $clog2(NF) : 1;

  // Upper function bits are zero for a valid function.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FIDX_W-1:0] fi(input logic [FUNC_W-1:0] f);
    return ({1'b0, f} < (FUNC_W + 1)'(NF)) ? FIDX_W'(f) : '0;
  endfunction

  function automatic logic fbit(input logic [NF-1:0] vec, input logic [FUNC_W-1:0] f);
    return vec[fi(f)];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Descriptor state
  // ==========================================================================

  logic [NUM_DESCS-1:0]                 in_use;
  logic [NUM_DESCS-1:0]                 retired;
  logic [NUM_DESCS-1:0]                 err;
  logic [NUM_DESCS-1:0]                 data_done;
  logic [NUM_DESCS-1:0]                 epoch;
  logic [NUM_DESCS-1:0]                 counted;
  logic [NUM_DESCS-1:0]                 picked_raw;
  logic [NUM_DESCS-1:0]                 xbank;
  logic [NUM_DESCS-1:0][    FUNC_W-1:0] owner;
  logic [NUM_DESCS-1:0][TICK_CNT_W-1:0] stamp;
  logic [NUM_DESCS-1:0][DESC_IDX_W-1:0] next;

  ebl_ffs2 #(
      .N    (NUM_DESCS),
      .GROUP(16)
  ) u_alloc_ffs (
      .vec  (~in_use),
      .found(desc_found),
      .idx  (desc_index)
  );

  // one descriptor freed a cycle
  logic                  free_found;
  logic [DESC_IDX_W-1:0] free_desc;

  ebl_ffs2 #(
      .N    (NUM_DESCS),
      .GROUP(16)
  ) u_free_ffs (
      .vec  (in_use & retired & x_idle),
      .found(free_found),
      .idx  (free_desc)
  );

  always_comb begin
    for (int k = 0; k < XLATE_LANES; k++) begin
      fence_inc[k]      = res_valid[k] && res_hit[k] && !picked_raw[res_desc[k]];
      fence_inc_func[k] = owner[res_desc[k]];
    end
  end

  // ==========================================================================
  // Function queues
  // ==========================================================================

  localparam int RD = 0;
  localparam int WR = 1;

  logic [1:0][NF-1:0][  DESC_IDX_W-1:0] head;
  logic [1:0][NF-1:0][  DESC_IDX_W-1:0] tail;
  logic [1:0][NF-1:0][DESC_COUNT_W-1:0] count;
  logic [1:0][NF-1:0]                   head_xr;
  logic [1:0][NF-1:0]                   head_dd;
  logic [1:0][NF-1:0][  TICK_CNT_W-1:0] head_stamp;
  logic [1:0][NF-1:0]                   head_late;
  logic [1:0][NF-1:0]                   filled;
  logic [1:0][NF-1:0][  DESC_IDX_W-1:0] second;

  // Read heads are picked ahead of their predecessors' outcome. Each
  // function keeps the count in the engine, the next one to pick and the
  // one behind it. The one behind is held in flops so that a pick walks one
  // link of the queue, not two, after the grant.
  localparam int AHEAD_MAX = 4;
  localparam int AHEAD_W   = 3;

  logic [        NF-1:0][   AHEAD_W-1:0] ahead;
  logic [        NF-1:0][DESC_IDX_W-1:0] next_rd;
  logic [        NF-1:0]                 next_xr;
  logic [        NF-1:0]                 next_ok;
  logic [        NF-1:0]                 rd_urgent;
  logic [        NF-1:0][DESC_IDX_W-1:0] after_rd;
  logic                                  take_rd;
  logic [    FUNC_W-1:0]                 rd_gnt_idx;
  logic [DESC_IDX_W-1:0]                 after_desc;
  logic                                  after_xr;
  logic [DESC_IDX_W-1:0]                 after_link;

  logic [           1:0]                 pop;
  logic [           1:0][    FUNC_W-1:0] pop_func;
  logic [           1:0][DESC_IDX_W-1:0] pop_head;
  logic [           1:0][DESC_IDX_W-1:0] pop_next;
  logic [           1:0][DESC_IDX_W-1:0] second_link;

  // The descriptor behind each queue head is held in flops as well, so a
  // head that leaves in the cycle of its grant or its engine's outcome is
  // replaced from one link of the queue.
  always_comb begin
    for (int q = 0; q < 2; q++) begin
      pop_head[q]    = head[q][fi(pop_func[q])];
      pop_next[q]    = second[q][fi(pop_func[q])];
      second_link[q] = next[pop_next[q]];
    end
  end

  // Descriptor behind the pick
  assign after_desc = after_rd[fi(rd_gnt_idx)];
  assign after_xr   = x_done[after_desc] || err[after_desc];
  assign after_link = next[after_desc];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count     <= '0;
      head_xr   <= '0;
      head_dd   <= '0;
      head_late <= '0;
      filled    <= '0;
      ahead     <= '0;
      next_ok   <= '0;
      rd_urgent <= '0;
    end else begin
      for (int q = 0; q < 2; q++) begin
        for (int f = 0; f < NF; f++) begin
          logic                    popping;
          logic                    pushing;
          logic                    changed;
          logic [  DESC_IDX_W-1:0] head_next;
          logic                    xr_next;
          logic                    dd_next;
          logic [  TICK_CNT_W-1:0] stamp_next;
          logic [DESC_COUNT_W-1:0] count_next;
          logic                    late_next;

          popping    = pop[q] && pop_func[q] == FUNC_W'(f);
          pushing    = acc_valid && acc_func == FUNC_W'(f) && acc_write == (q == WR);
          changed    = 1'b0;
          head_next  = head[q][f];
          xr_next    = head_xr[q][f];
          dd_next    = head_dd[q][f];
          stamp_next = head_stamp[q][f];

          if (popping && count[q][f] > DESC_COUNT_W'(1)) begin
            changed    = 1'b1;
            head_next  = pop_next[q];
            xr_next    = x_done[pop_next[q]] || err[pop_next[q]];
            dd_next    = data_done[pop_next[q]];
            stamp_next = stamp[pop_next[q]];
          end else if (pushing && (count[q][f] == '0 || (popping && count[q][f] == DESC_COUNT_W'(1)))) begin
            changed    = 1'b1;
            head_next  = acc_desc;
            xr_next    = acc_err;
            dd_next    = 1'b0;
            stamp_next = acc_stamp;
          end

          // Results on the head
          for (int k = 0; k < XLATE_LANES; k++) begin
            if (res_valid[k] && res_desc[k] == head_next) begin
              xr_next = 1'b1;
            end
          end
          if (dd_valid && dd_desc == head_next) begin
            dd_next = 1'b1;
          end

          // The deadline of a head is compared a cycle ahead, from the stamp
          // already held, and a new head waits one cycle for its own flag.
          count_next = count[q][f] + DESC_COUNT_W'(pushing) - DESC_COUNT_W'(popping);
          late_next  = !changed && (count[q][f] != '0)
                    && ((tick_count - head_stamp[q][f]) >= TICK_CNT_W'(TIMEOUT_TICKS));

          if (pushing) begin
            tail[q][f] <= acc_desc;
          end
          if (popping && count[q][f] > DESC_COUNT_W'(1)) begin
            second[q][f] <= (count[q][f] > DESC_COUNT_W'(2)) ? second_link[q] : acc_desc;
          end else if (pushing && !popping && count[q][f] == DESC_COUNT_W'(1)) begin
            second[q][f] <= acc_desc;
          end
          count[q][f]      <= count_next;
          filled[q][f]     <= count_next != '0;
          head_late[q][f]  <= late_next;
          head[q][f]       <= head_next;
          head_xr[q][f]    <= xr_next;
          head_dd[q][f]    <= dd_next;
          head_stamp[q][f] <= stamp_next;
          if (!changed && count[q][f] == '0 && !pushing) begin
            head_xr[q][f] <= 1'b0;
            head_dd[q][f] <= 1'b0;
          end

          if (q == RD) begin
            logic                    taking;
            logic                    sent_back;
            logic [     AHEAD_W-1:0] ahead_next;
            logic [  DESC_IDX_W-1:0] pick_next;
            logic                    pick_xr;
            logic [  DESC_IDX_W-1:0] behind_next;
            logic [DESC_COUNT_W-1:0] left;

            taking      = take_rd && rd_gnt_idx == FUNC_W'(f);
            sent_back   = (rd_return || rd_yield) && rd_done_func == FUNC_W'(f);
            left        = count[RD][f] - DESC_COUNT_W'(ahead[f]);
            pick_next   = next_rd[f];
            pick_xr     = next_xr[f];
            behind_next = after_rd[f];

            // A head sent back cancels the picks behind it, and the engine
            // drops those, so the queue head is the next pick again.
            if (sent_back) begin
              ahead_next = '0;
              pick_next  = head_next;
              pick_xr    = xr_next;
              if (popping && count[RD][f] > DESC_COUNT_W'(1)) begin
                behind_next = (count[RD][f] > DESC_COUNT_W'(2)) ? second_link[RD] : acc_desc;
              end else begin
                behind_next = (count[RD][f] > DESC_COUNT_W'(1)) ? pop_next[RD] : acc_desc;
              end
            end else begin
              ahead_next = ahead[f] + AHEAD_W'(taking) - AHEAD_W'(popping);
              if (taking && left > DESC_COUNT_W'(1)) begin
                pick_next   = after_desc;
                pick_xr     = after_xr;
                behind_next = (left > DESC_COUNT_W'(2)) ? after_link : acc_desc;
              end else if ((taking || !next_ok[f]) && pushing) begin
                pick_next = acc_desc;
                pick_xr   = acc_err;
              end else if (pushing && left == DESC_COUNT_W'(1)) begin
                behind_next = acc_desc;
              end
              for (int k = 0; k < XLATE_LANES; k++) begin
                if (res_valid[k] && res_desc[k] == pick_next) begin
                  pick_xr = 1'b1;
                end
              end
            end

            ahead[f] <= ahead_next;
            next_rd[f] <= pick_next;
            after_rd[f] <= behind_next;
            next_xr[f] <= pick_xr;
            next_ok[f] <= count_next > DESC_COUNT_W'(ahead_next);

            // Urgent heads, a cycle ahead
            rd_urgent[f] <= ahead_next == '0 && count_next != '0
                         && (quiesce[f] || !bme[f] || late_next);
          end
        end
      end
    end
  end

  // links at the tail
  always_ff @(posedge clk) begin
    if (acc_valid) begin
      if (count[acc_write][fi(acc_func)] != '0) begin
        next[tail[acc_write][fi(acc_func)]] <= acc_desc;
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      queues_empty[f] = (count[RD][f] == '0) && (count[WR][f] == '0);
    end
  end

  // ==========================================================================
  // Per-descriptor flags
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use    <= '0;
      retired   <= '0;
      data_done <= '0;
      counted   <= '0;
      desc_used <= '0;
    end else begin
      if (desc_alloc) begin
        in_use[desc_index]    <= 1'b1;
        retired[desc_index]   <= 1'b0;
        data_done[desc_index] <= 1'b0;
        counted[desc_index]   <= 1'b0;
      end
      if (free_found) begin
        in_use[free_desc] <= 1'b0;
      end
      for (int f = 0; f < NF; f++) begin
        desc_used[f] <= desc_used[f]
                      + DESC_COUNT_W'(desc_alloc && desc_alloc_func == FUNC_W'(f))
                      - DESC_COUNT_W'(free_found && owner[free_desc] == FUNC_W'(f));
      end
      for (int q = 0; q < 2; q++) begin
        if (pop[q]) begin
          retired[pop_head[q]] <= 1'b1;
        end
      end
      if (dd_valid) begin
        data_done[dd_desc] <= 1'b1;
      end
      for (int k = 0; k < XLATE_LANES; k++) begin
        if (res_valid[k]) begin
          counted[res_desc[k]] <= res_hit[k] && !picked_raw[res_desc[k]];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid) begin
      owner[acc_desc] <= acc_func;
      err[acc_desc]   <= acc_err;
      stamp[acc_desc] <= acc_stamp;
    end
    for (int k = 0; k < XLATE_LANES; k++) begin
      if (res_valid[k]) begin
        epoch[res_desc[k]] <= res_epoch[k];
        xbank[res_desc[k]] <= 1'(k);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      ret_valid[k] = pop[k];
      ret_desc[k]  = pop_head[k];
    end
  end

  // ==========================================================================
  // Head pick
  // ==========================================================================

  logic [    NF-1:0] rd_blocked;
  logic [    NF-1:0] wr_busy;
  logic [    NF-1:0] rd_cand;
  logic [    NF-1:0] rd_req;
  logic [    NF-1:0] wr_cand;
  logic              rd_gnt_valid;
  logic              wr_gnt_valid;
  logic [FUNC_W-1:0] wr_gnt_idx;
  logic              take_wr;
  logic              prefer_wr;
  logic [FIDX_W-1:0] rd_gnt_index;
  logic [FIDX_W-1:0] wr_gnt_index;

  assign rd_gnt_idx = FUNC_W'(rd_gnt_index);
  assign wr_gnt_idx = FUNC_W'(wr_gnt_index);

  // The stop of a function is registered to keep bme and quiesce off the
  // pick. A head picked in the cycle its function stops is still refused by
  // its engine, which checks bme and quiesce again when it takes the head.
  logic [NF-1:0] stopped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped <= '0;
    end else begin
      stopped <= quiesce | ~bme;
    end
  end

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      logic urgent_rd;
      logic urgent_wr;
      urgent_rd = stopped[f] || head_late[RD][f];
      urgent_wr = stopped[f] || head_late[WR][f];
      if (ahead[f] == '0) begin
        rd_cand[f] = filled[RD][f] && (head_xr[RD][f] || urgent_rd)
                  && (!rd_blocked[f] || urgent_rd);
      end else begin
        rd_cand[f] = next_ok[f] && next_xr[f] && !rd_blocked[f] && !stopped[f]
                  && (ahead[f] != AHEAD_W'(AHEAD_MAX));
      end
      wr_cand[f] = filled[WR][f] && !wr_busy[f] && wr_idle[f]
                && head_dd[WR][f] && (head_xr[WR][f] || urgent_wr);
    end
  end

  // Heads past their deadline go first, and a read waiting for buffer space
  // gives the engine up to them, so that no head answers late.
  assign rd_urgent_wait = |rd_urgent;
  assign rd_req = rd_urgent_wait ? rd_urgent : rd_cand;

  // Unused library outputs
  /* verilator lint_off PINCONNECTEMPTY */
  ebl_rr_arb #(
      .N(NF)
  ) u_rd_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (rd_req),
      .advance  (take_rd),
      .gnt      (),
      .gnt_valid(rd_gnt_valid),
      .gnt_idx  (rd_gnt_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Unused library outputs
  /* verilator lint_off PINCONNECTEMPTY */
  ebl_rr_arb #(
      .N(NF)
  ) u_wr_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (wr_cand),
      .advance  (take_wr),
      .gnt      (),
      .gnt_valid(wr_gnt_valid),
      .gnt_idx  (wr_gnt_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign take_rd = rd_gnt_valid && rd_engine_free && (!wr_gnt_valid || !prefer_wr);
  assign take_wr = wr_gnt_valid && !take_rd;
  assign pop[WR] = take_wr;
  assign pop_func[WR] = wr_gnt_idx;
  assign pop[RD] = rd_pop;
  assign pop_func[RD] = rd_done_func;

  logic [DESC_IDX_W-1:0] sel_desc;
  logic [FUNC_W-1:0] sel_func;

  assign sel_func = take_rd ? rd_gnt_idx : wr_gnt_idx;
  assign sel_desc = take_rd ? next_rd[fi(rd_gnt_idx)] : head[WR][fi(wr_gnt_idx)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_blocked    <= '0;
      wr_busy       <= '0;
      prefer_wr     <= 1'b0;
      rd_pick_valid <= 1'b0;
      wr_pick_valid <= 1'b0;
    end else begin
      rd_pick_valid <= take_rd;
      wr_pick_valid <= take_wr;
      if (take_rd || take_wr) begin
        prefer_wr <= take_rd;
      end
      if (take_wr) begin
        wr_busy[wr_gnt_index] <= 1'b1;
      end
      if (wr_pick_valid) begin
        wr_busy[fi(pick_func)] <= 1'b0;
      end
      rd_blocked <= rd_blocked & ~rd_unblock;
      if (rd_return) begin
        rd_blocked[fi(rd_done_func)] <= 1'b1;
      end
    end
  end

  // An urgent head can be taken before its lookup ends. A hit that lands in
  // the cycle of the take is counted and goes with the head. A later answer
  // is neither counted nor marked done, because the engine holds the head as
  // untranslated and will not release a count for it.
  logic [XLATE_LANES-1:0] sel_hit;

  always_comb begin
    for (int k = 0; k < XLATE_LANES; k++) begin
      sel_hit[k] = fence_inc[k] && res_desc[k] == sel_desc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      picked_raw <= '0;
    end else begin
      if (desc_alloc) begin
        picked_raw[desc_index] <= 1'b0;
      end
      if ((take_rd || take_wr) && !x_done[sel_desc]) begin
        picked_raw[sel_desc] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_rd || take_wr) begin
      pick_func    <= sel_func;
      pick_err     <= err[sel_desc];
      pick_xdone   <= x_done[sel_desc] && !picked_raw[sel_desc];
      pick_stamp   <= stamp[sel_desc];
      pick_epoch   <= sel_hit[0] ? res_epoch[0] : (sel_hit[1] ? res_epoch[1] : epoch[sel_desc]);
      pick_counted <= counted[sel_desc] || (sel_hit != '0);
    end
  end

  // ==========================================================================
  // Descriptor RAMs
  // ==========================================================================

  logic [XLATE_LANES-1:0][XRES_W-1:0] xres_rdata;
  logic                                pick_xbank;

  always_ff @(posedge clk) begin
    if (take_rd || take_wr) begin
      pick_xbank <= xbank[sel_desc];
    end
  end

  ebl_ram_1r1w #(
      .WIDTH(DESC_D_W),
      .DEPTH(NUM_DESCS)
  ) u_head_ram (
      .clk  (clk),
      .we   (acc_valid),
      .waddr(acc_desc),
      .wdata(acc_data),
      .re   (take_rd || take_wr),
      .raddr(sel_desc),
      .rdata(pick_data)
  );

  ebl_ram_1r1w #(
      .WIDTH(WINFO_W),
      .DEPTH(NUM_DESCS)
  ) u_winfo_ram (
      .clk  (clk),
      .we   (dd_valid),
      .waddr(dd_desc),
      .wdata(dd_info),
      .re   (take_wr),
      .raddr(sel_desc),
      .rdata(pick_winfo)
  );

  for (genvar k = 0; k < XLATE_LANES; k++) begin : g_xres
    ebl_ram_1r1w #(
        .WIDTH(XRES_W),
        .DEPTH(NUM_DESCS)
    ) u_xres_ram (
        .clk  (clk),
        .we   (res_valid[k]),
        .waddr(res_desc[k]),
        .wdata(res_data[k]),
        .re   (take_rd || take_wr),
        .raddr(sel_desc),
        .rdata(xres_rdata[k])
    );
  end

  assign pick_xres = xres_rdata[pick_xbank];

endmodule
