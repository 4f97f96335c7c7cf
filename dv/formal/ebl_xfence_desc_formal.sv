// ============================================================================
// ebl_xfence_desc_formal.sv : proof harness of the descriptor epoch hand-off
// ============================================================================

module ebl_xfence_desc_formal
  import ebl_pkg::*;
#(
    parameter int NF         = 2,
    parameter int NUM_DESCS  = 4,
    parameter int DESC_IDX_W = 2,
    parameter int XRES_W     = PFN_W + 5,
    parameter int WINFO_W    = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [        NF-1:0] bme,
    input logic [        NF-1:0] quiesce,
    input logic [        NF-1:0] miss_full,
    input logic [TICK_CNT_W-1:0] tick_count,

    // front: a descriptor taken in one cycle is accepted in the next
    input logic               alloc_take,
    input logic [ FUNC_W-1:0] alloc_func,
    input logic               acc_write,
    input logic               acc_err,
    input logic [PASID_W-1:0] acc_pasid,
    input logic [  VPN_W-1:0] acc_vpn,

    // TLB answers
    input logic              [1:0]                 rsp_valid,
    input logic              [1:0][DESC_IDX_W-1:0] rsp_desc,
    input ebl_xlate_status_e [1:0]                 rsp_status,
    input logic              [1:0][     PFN_W-1:0] rsp_pfn,
    input logic              [1:0]                 rsp_ns,
    input ebl_fault_e        [1:0]                 rsp_fault,
    input logic              [1:0]                 rsp_epoch,

    // write data and engines
    input logic                  dd_valid,
    input logic [DESC_IDX_W-1:0] dd_desc,
    input logic [   WINFO_W-1:0] dd_info,
    input logic                  rd_engine_free,
    input logic                  rd_pop,
    input logic                  rd_return,
    input logic                  rd_yield,
    input logic [    FUNC_W-1:0] rd_done_func,
    input logic [        NF-1:0] rd_unblock,
    input logic [        NF-1:0] wr_idle
);

  // ==========================================================================
  // Units
  // ==========================================================================

  localparam int DESC_D_W = DESC_IDX_W;
  localparam int FIDX_W = (NF > 1) ? $clog2(NF) : 1;

  logic                                  desc_found;
  logic [DESC_IDX_W-1:0]                 desc_index;
  logic                                  desc_alloc;
  logic [        NF-1:0][           8:0] desc_used;
  logic                                  acc_valid;
  logic [DESC_IDX_W-1:0]                 acc_desc;
  logic [    FUNC_W-1:0]                 acc_func;
  logic [TICK_CNT_W-1:0]                 acc_stamp;

  logic [           1:0]                 ret_valid;
  logic [           1:0][DESC_IDX_W-1:0] ret_desc;
  logic                                  req_valid;
  logic [DESC_IDX_W-1:0]                 req_desc;
  logic [    FUNC_W-1:0]                 req_func;
  logic [   PASID_W-1:0]                 req_pasid;
  logic [     VPN_W-1:0]                 req_vpn;
  logic                                  req_write;
  logic                                  cancel_valid;
  logic [DESC_IDX_W-1:0]                 cancel_desc;
  logic [           1:0]                 res_valid;
  logic [           1:0][DESC_IDX_W-1:0] res_desc;
  logic [           1:0]                 res_hit;
  logic [           1:0]                 res_epoch;
  logic [           1:0][    XRES_W-1:0] res_data;
  logic [ NUM_DESCS-1:0]                 x_done;
  logic [ NUM_DESCS-1:0]                 x_idle;
  logic [           2:0]                 look_valid;
  logic [           2:0][    FUNC_W-1:0] look_func;

  logic [           1:0]                 fence_inc;
  logic [           1:0][    FUNC_W-1:0] fence_inc_func;
  logic                                  rd_pick_valid;
  logic                                  rd_urgent_wait;
  logic                                  wr_pick_valid;
  logic [    FUNC_W-1:0]                 pick_func;
  logic                                  pick_err;
  logic                                  pick_xdone;
  logic [TICK_CNT_W-1:0]                 pick_stamp;
  logic                                  pick_epoch;
  logic                                  pick_counted;
  logic [  DESC_D_W-1:0]                 pick_data;
  logic [    XRES_W-1:0]                 pick_xres;
  logic [   WINFO_W-1:0]                 pick_winfo;
  logic [        NF-1:0]                 queues_empty;

  // the front's acceptance register
  assign desc_alloc = alloc_take && desc_found;
  assign acc_stamp  = tick_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_valid <= 1'b0;
    end else begin
      acc_valid <= desc_alloc;
    end
  end

  always_ff @(posedge clk) begin
    acc_desc <= desc_index;
    acc_func <= alloc_func;
  end

  ebl_dma_xsched #(
      .NF        (NF),
      .XRES_W    (XRES_W),
      .NUM_DESCS (NUM_DESCS),
      .DESC_IDX_W(DESC_IDX_W)
  ) xs (
      .clk         (clk),
      .rst_n       (rst_n),
      .quiesce     (quiesce),
      .acc_valid   (acc_valid),
      .acc_desc    (acc_desc),
      .acc_func    (acc_func),
      .acc_write   (acc_write),
      .acc_err     (acc_err),
      .acc_pasid   (acc_pasid),
      .acc_vpn     (acc_vpn),
      .ret_valid   (ret_valid),
      .ret_desc    (ret_desc),
      .req_valid   (req_valid),
      .req_desc    (req_desc),
      .req_func    (req_func),
      .req_pasid   (req_pasid),
      .req_vpn     (req_vpn),
      .req_write   (req_write),
      .rsp_valid   (rsp_valid),
      .rsp_desc    (rsp_desc),
      .rsp_status  (rsp_status),
      .rsp_pfn     (rsp_pfn),
      .rsp_ns      (rsp_ns),
      .rsp_fault   (rsp_fault),
      .rsp_epoch   (rsp_epoch),
      .cancel_valid(cancel_valid),
      .cancel_desc (cancel_desc),
      .miss_full   (miss_full),
      .res_valid   (res_valid),
      .res_desc    (res_desc),
      .res_hit     (res_hit),
      .res_epoch   (res_epoch),
      .res_data    (res_data),
      .x_done      (x_done),
      .x_idle      (x_idle),
      .look_valid  (look_valid),
      .look_func   (look_func)
  );

  ebl_dma_desc #(
      .NF        (NF),
      .DESC_D_W  (DESC_D_W),
      .XRES_W    (XRES_W),
      .WINFO_W   (WINFO_W),
      .NUM_DESCS (NUM_DESCS),
      .DESC_IDX_W(DESC_IDX_W)
  ) ds (
      .clk            (clk),
      .rst_n          (rst_n),
      .bme            (bme),
      .quiesce        (quiesce),
      .tick_count     (tick_count),
      .desc_found     (desc_found),
      .desc_index     (desc_index),
      .desc_alloc     (desc_alloc),
      .desc_alloc_func(alloc_func),
      .desc_used      (desc_used),
      .acc_valid      (acc_valid),
      .acc_desc       (acc_desc),
      .acc_func       (acc_func),
      .acc_write      (acc_write),
      .acc_err        (acc_err),
      .acc_stamp      (acc_stamp),
      .acc_data       (acc_desc),
      .res_valid      (res_valid),
      .res_desc       (res_desc),
      .res_hit        (res_hit),
      .res_epoch      (res_epoch),
      .res_data       (res_data),
      .x_done         (x_done),
      .x_idle         (x_idle),
      .fence_inc      (fence_inc),
      .fence_inc_func (fence_inc_func),
      .dd_valid       (dd_valid),
      .dd_desc        (dd_desc),
      .dd_info        (dd_info),
      .ret_valid      (ret_valid),
      .ret_desc       (ret_desc),
      .rd_engine_free (rd_engine_free),
      .rd_pop         (rd_pop),
      .rd_return      (rd_return),
      .rd_yield       (rd_yield),
      .rd_done_func   (rd_done_func),
      .rd_unblock     (rd_unblock),
      .rd_pick_valid  (rd_pick_valid),
      .rd_urgent_wait (rd_urgent_wait),
      .wr_idle        (wr_idle),
      .wr_pick_valid  (wr_pick_valid),
      .pick_func      (pick_func),
      .pick_err       (pick_err),
      .pick_xdone     (pick_xdone),
      .pick_stamp     (pick_stamp),
      .pick_epoch     (pick_epoch),
      .pick_counted   (pick_counted),
      .pick_data      (pick_data),
      .pick_xres      (pick_xres),
      .pick_winfo     (pick_winfo),
      .queues_empty   (queues_empty)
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
  // Shadows built from the ports
  // ==========================================================================

  // The head data of a descriptor is its own index, so a pick names the
  // descriptor it was taken from.
  logic                  picked;
  logic [DESC_IDX_W-1:0] picked_desc;

  assign picked      = rd_pick_valid || wr_pick_valid;
  assign picked_desc = pick_data;

  // what each descriptor was accepted with, the answer it took, its count,
  // and whether an engine was given it untranslated
  logic [NUM_DESCS-1:0]             s_acc;
  logic [NUM_DESCS-1:0][FUNC_W-1:0] s_func;
  logic [NUM_DESCS-1:0]             s_write;
  logic [NUM_DESCS-1:0]             s_err;
  logic [NUM_DESCS-1:0]             s_res;
  logic [NUM_DESCS-1:0]             s_hit;
  logic [NUM_DESCS-1:0][XRES_W-1:0] s_xres;
  logic [NUM_DESCS-1:0]             s_count;
  logic [NUM_DESCS-1:0]             s_count_epoch;
  logic [NUM_DESCS-1:0]             s_raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_acc   <= '0;
      s_res   <= '0;
      s_count <= '0;
      s_raw   <= '0;
    end else begin
      if (desc_alloc) begin
        s_acc[desc_index]   <= 1'b0;
        s_res[desc_index]   <= 1'b0;
        s_count[desc_index] <= 1'b0;
        s_raw[desc_index]   <= 1'b0;
      end
      if (acc_valid) begin
        s_acc[acc_desc] <= 1'b1;
      end
      for (int k = 0; k < 2; k++) begin
        if (res_valid[k]) begin
          s_res[res_desc[k]] <= 1'b1;
        end
        if (fence_inc[k]) begin
          s_count[res_desc[k]] <= 1'b1;
        end
      end
      if (picked && !pick_xdone) begin
        s_raw[picked_desc] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid) begin
      s_func[acc_desc]  <= acc_func;
      s_write[acc_desc] <= acc_write;
      s_err[acc_desc]   <= acc_err;
    end
    for (int k = 0; k < 2; k++) begin
      if (res_valid[k]) begin
        s_hit[res_desc[k]]  <= res_hit[k];
        s_xres[res_desc[k]] <= res_data[k];
      end
      if (fence_inc[k]) begin
        s_count_epoch[res_desc[k]] <= res_epoch[k];
      end
    end
  end

  // lookups sent to the TLB, one and two cycles back
  logic [2:1]                 lk_valid;
  logic [2:1][DESC_IDX_W-1:0] lk_desc;
  logic [2:1][    FUNC_W-1:0] lk_func;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lk_valid <= '0;
    end else begin
      lk_valid <= {lk_valid[1], req_valid};
    end
  end

  always_ff @(posedge clk) begin
    lk_desc <= {lk_desc[1], req_desc};
    lk_func <= {lk_func[1], req_func};
  end

  // read heads the engine holds per function: a head sent back or yielded
  // takes the younger ones with it, and a pick that arrives in that cycle
  // or the next is dropped
  logic [NF-1:0][2:0] held;
  logic [NF-1:0]      kill_prev;
  logic [NF-1:0]      in_flight;

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      in_flight[f] = rd_pick_valid && pick_func == FUNC_W'(f) && !kill_prev[f];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held      <= '0;
      kill_prev <= '0;
    end else begin
      for (int f = 0; f < NF; f++) begin
        logic kill;
        kill = (rd_return || rd_yield) && rd_done_func == FUNC_W'(f);
        kill_prev[f] <= kill;
        if (kill) begin
          held[f] <= '0;
        end else begin
          held[f] <= held[f] + 3'(in_flight[f]) - 3'(rd_pop && rd_done_func == FUNC_W'(f));
        end
      end
    end
  end

  // ==========================================================================
  // Contracts of the neighbours
  // ==========================================================================

  always_comb begin
    if (rst_n && started) begin
      // front: descriptors of valid functions
      assume (int'(alloc_func) < NF);

      // TLB: lane 0 answers the lookup of two cycles before, lane 1 carries
      // hits and faults only
      assume (!rsp_valid[0] || (lk_valid[2] && rsp_desc[0] == lk_desc[2]));
      assume (!rsp_valid[1] || rsp_status[1] == XLATE_HIT || rsp_status[1] == XLATE_FAULT);

      // read engine: one outcome a cycle, for a head it holds
      assume (32'(rd_pop) + 32'(rd_return) + 32'(rd_yield) <= 1);
      assume (!(rd_pop || rd_return || rd_yield)
          || (int'(rd_done_func) < NF && held[FIDX_W'(rd_done_func)] != '0));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A result taken from the TLB is its answer on the same lane, once for
  // each acceptance. A hit is counted under the answer's epoch for the
  // function the descriptor was accepted with, unless an engine already
  // holds the descriptor untranslated.
  logic [NUM_DESCS-1:0] raw_now;

  always_comb begin
    for (int d = 0; d < NUM_DESCS; d++) begin
      raw_now[d] = s_raw[d] || (picked && !pick_xdone && picked_desc == DESC_IDX_W'(d));
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_lane
    result_is_answer :
    assert property (@(posedge clk) !(rst_n && started && res_valid[k])
        || (rsp_valid[k] && rsp_desc[k] == res_desc[k] && res_epoch[k] == rsp_epoch[k]
            && res_hit[k] == (rsp_status[k] == XLATE_HIT)
            && res_data[k] == {rsp_pfn[k], rsp_ns[k], rsp_fault[k]}
            && s_acc[res_desc[k]] && !s_res[res_desc[k]]));

    hit_counted :
    assert property (@(posedge clk) !(rst_n && started)
        || (fence_inc[k] == (res_valid[k] && res_hit[k] && !raw_now[res_desc[k]])
            && (!fence_inc[k] || fence_inc_func[k] == s_func[res_desc[k]])));
  end

  result_once :
  assert property (@(posedge clk) !(rst_n && started && res_valid == 2'b11)
      || res_desc[0] != res_desc[1]);

  // A lookup is sent for its descriptor's function, which the fence sees as
  // busy from the request to the lane-0 answer, and a hit answered there is
  // counted while its lookup is still in the last stage.
  lookup_busy :
  assert property (@(posedge clk) !(rst_n && started)
      || (look_valid == {lk_valid, req_valid}
          && (!req_valid || (s_acc[req_desc] && look_func[0] == s_func[req_desc]))
          && (!lk_valid[1] || look_func[1] == lk_func[1])
          && (!lk_valid[2] || look_func[2] == lk_func[2])));

  hit_while_busy :
  assert property (@(posedge clk) !(rst_n && started && fence_inc[0])
      || (look_valid[2] && look_func[2] == fence_inc_func[0]));

  // A picked head carries its descriptor's function, error and count, with
  // the epoch of the count, and a translated head carries the frame of its
  // answer and is counted exactly when the answer was a hit.
  pick_matches :
  assert property (@(posedge clk) !(rst_n && started && picked)
      || (s_acc[picked_desc] && pick_func == s_func[picked_desc]
          && s_write[picked_desc] == wr_pick_valid && pick_err == s_err[picked_desc]
          && pick_counted == s_count[picked_desc]
          && (!pick_counted || pick_epoch == s_count_epoch[picked_desc])
          && (!pick_xdone || (s_res[picked_desc] && pick_xres == s_xres[picked_desc]
                              && pick_counted == s_hit[picked_desc]))));

  // ==========================================================================
  // Helper invariants
  // ==========================================================================

  localparam logic [2:0] XS_NONE = 3'd0;
  localparam logic [2:0] XS_QUEUED = 3'd1;
  localparam logic [2:0] XS_LOOKUP = 3'd2;
  localparam logic [2:0] XS_PARKED = 3'd3;
  localparam logic [2:0] XS_DONE = 3'd4;
  localparam logic [2:0] XS_CANCEL = 3'd5;
  localparam int AHEAD_MAX = 4;
  localparam int RD = 0;
  localparam int WR = 1;

  logic [NUM_DESCS-1:0][          2:0]             xstate;
  logic [NUM_DESCS-1:0]                            active;
  logic [NUM_DESCS-1:0]                            listed;
  logic [NUM_DESCS-1:0][          1:0]             queued;
  logic [NUM_DESCS-1:0][ DESC_D_W-1:0]             head_mem;
  logic [          1:0][NUM_DESCS-1:0][XRES_W-1:0] xres_mem;

  for (genvar d = 0; d < NUM_DESCS; d++) begin : g_state
    assign xstate[d] = 3'(xs.xstate[d]);
    assign active[d]   = xstate[d] == XS_QUEUED || xstate[d] == XS_LOOKUP
                      || xstate[d] == XS_PARKED || xstate[d] == XS_CANCEL;
    assign listed[d] = xstate[d] == XS_QUEUED && !(xs.retry_valid && xs.retry_desc_q == d);
    assign queued[d] = {2{ds.in_use[d] && s_acc[d] && !ds.retired[d]}} & {s_write[d], !s_write[d]};
    assign head_mem[d] = ds.u_head_ram.g_flops.mem[d];
    assign xres_mem[0][d] = ds.g_xres[0].u_xres_ram.g_flops.mem[d];
    assign xres_mem[1][d] = ds.g_xres[1].u_xres_ram.g_flops.mem[d];
  end

  // descriptor flags against the shadow
  for (genvar d = 0; d < NUM_DESCS; d++) begin : g_desc
    desc_state :
    assert property (@(posedge clk) !(rst_n && started)
        || (xstate[d] <= XS_CANCEL
            && (!active[d] || (ds.in_use[d] && s_acc[d] && !s_res[d]))
            && (!(ds.in_use[d] && !s_acc[d]) || (acc_valid && acc_desc == d))
            && (!s_res[d] || (s_acc[d] && xstate[d] == XS_DONE))
            && (!(ds.in_use[d] && s_acc[d] && !s_res[d]) || xstate[d] != XS_DONE)));

    desc_count :
    assert property (@(posedge clk) !(rst_n && started)
        || ((!s_count[d] || (s_res[d] && s_hit[d]))
            && (!(s_res[d] && s_hit[d] && !s_raw[d]) || s_count[d])
            && ds.counted[d] == s_count[d]
            && ds.picked_raw[d] == raw_now[d]
            && (!s_count[d] || ds.epoch[d] == s_count_epoch[d])));

    desc_stored :
    assert property (@(posedge clk) !(rst_n && started)
        || ((!s_res[d] || xres_mem[ds.xbank[d]][d] == s_xres[d])
            && (!s_acc[d] || (ds.owner[d] == s_func[d] && ds.err[d] == s_err[d]
                              && head_mem[d] == DESC_D_W'(d) && int'(s_func[d]) < NF))));

    cancel_state :
    assert property (@(posedge clk) !(rst_n && started)
        || ((xstate[d] == XS_CANCEL) == (cancel_valid && cancel_desc == d)));

    lookup_state :
    assert property (@(posedge clk) !(rst_n && started)
        || ((xstate[d] == XS_LOOKUP) == ((xs.q1_valid && xs.q1_desc == d)
                                          || (xs.q2_valid && xs.q2_desc == d)
                                          || (xs.q3_valid && xs.q3_desc == d))));
  end

  // the front's acceptance
  accept_fresh :
  assert property (@(posedge clk) !(rst_n && started && acc_valid)
      || (ds.in_use[acc_desc] && !s_acc[acc_desc] && !ds.retired[acc_desc]
          && !s_res[acc_desc] && !s_count[acc_desc] && !s_raw[acc_desc]
          && (xstate[acc_desc] == XS_NONE || xstate[acc_desc] == XS_DONE)
          && int'(acc_func) < NF));

  // lookup stages and the retry push
  lookup_stages :
  assert property (@(posedge clk) !(rst_n && started)
      || (lk_valid == {xs.q3_valid, xs.q2_valid}
          && (!xs.q2_valid || (lk_desc[1] == xs.q2_desc && lk_func[1] == xs.q2_func))
          && (!xs.q3_valid || (lk_desc[2] == xs.q3_desc && lk_func[2] == xs.q3_func))
          && (!xs.q1_valid || xs.q1_func == s_func[xs.q1_desc])
          && (!xs.q2_valid || xs.q2_func == s_func[xs.q2_desc])
          && (!xs.q3_valid || xs.q3_func == s_func[xs.q3_desc])
          && !(xs.q1_valid && xs.q2_valid && xs.q1_desc == xs.q2_desc)
          && !(xs.q1_valid && xs.q3_valid && xs.q1_desc == xs.q3_desc)
          && !(xs.q2_valid && xs.q3_valid && xs.q2_desc == xs.q3_desc)));

  retry_pending :
  assert property (@(posedge clk) !(rst_n && started && xs.retry_valid)
      || (xstate[xs.retry_desc_q] == XS_QUEUED && xs.retry_func_q == s_func[xs.retry_desc_q]));

  // Each list is walked from its head: its first count entries are distinct
  // members that end at its tail, and no other descriptor is a member.
  for (genvar f = 0; f < NF; f++) begin : g_func
    logic [NUM_DESCS-1:0][DESC_IDX_W-1:0]                 upath;
    logic [          1:0][ NUM_DESCS-1:0][DESC_IDX_W-1:0] qpath;
    logic                                                 ulist_bad;
    logic [          1:0]                                 queue_bad;
    int                                                   umembers;
    int                                                   qmembers  [2];

    always_comb begin
      upath[0] = xs.uhead[f];
      for (int q = 0; q < 2; q++) begin
        qpath[q][0] = ds.head[q][f];
      end
      for (int i = 1; i < NUM_DESCS; i++) begin
        upath[i] = xs.unext[upath[i-1]];
        for (int q = 0; q < 2; q++) begin
          qpath[q][i] = ds.next[qpath[q][i-1]];
        end
      end

      ulist_bad = int'(xs.ucount[f]) > NUM_DESCS;
      queue_bad = '0;
      for (int q = 0; q < 2; q++) begin
        queue_bad[q] = int'(ds.count[q][f]) > NUM_DESCS;
      end
      for (int i = 0; i < NUM_DESCS; i++) begin
        if (i < int'(xs.ucount[f])) begin
          if (!listed[upath[i]] || s_func[upath[i]] != FUNC_W'(f)) begin
            ulist_bad = 1'b1;
          end
          for (int j = 0; j < i; j++) begin
            if (upath[j] == upath[i]) begin
              ulist_bad = 1'b1;
            end
          end
        end
        for (int q = 0; q < 2; q++) begin
          if (i < int'(ds.count[q][f])) begin
            if (!queued[qpath[q][i]][q] || s_func[qpath[q][i]] != FUNC_W'(f)) begin
              queue_bad[q] = 1'b1;
            end
            for (int j = 0; j < i; j++) begin
              if (qpath[q][j] == qpath[q][i]) begin
                queue_bad[q] = 1'b1;
              end
            end
          end
        end
      end
      if (xs.ucount[f] != '0 && upath[int'(xs.ucount[f])-1] != xs.utail[f]) begin
        ulist_bad = 1'b1;
      end
      for (int q = 0; q < 2; q++) begin
        if (ds.count[q][f] != '0 && qpath[q][int'(ds.count[q][f])-1] != ds.tail[q][f]) begin
          queue_bad[q] = 1'b1;
        end
      end

      umembers = 0;
      qmembers[0] = 0;
      qmembers[1] = 0;
      for (int d = 0; d < NUM_DESCS; d++) begin
        if (s_func[d] == FUNC_W'(f)) begin
          umembers = umembers + int'(listed[d]);
          qmembers[0] = qmembers[0] + int'(queued[d][0]);
          qmembers[1] = qmembers[1] + int'(queued[d][1]);
        end
      end
    end

    untranslated_list :
    assert property (@(posedge clk) !(rst_n && started)
        || (!ulist_bad && umembers == int'(xs.ucount[f])));

    function_queues :
    assert property (@(posedge clk) !(rst_n && started)
        || (queue_bad == '0 && qmembers[0] == int'(ds.count[RD][f])
            && qmembers[1] == int'(ds.count[WR][f])));

    // the read picks ahead of the queue head, and the heads the engine holds
    read_ahead :
    assert property (@(posedge clk) !(rst_n && started)
        || (int'(ds.ahead[f]) <= AHEAD_MAX && 9'(ds.ahead[f]) <= ds.count[RD][f]
            && ds.next_ok[f] == (ds.count[RD][f] > 9'(ds.ahead[f]))
            && (!ds.next_ok[f] || ds.next_rd[f] == qpath[RD][ds.ahead[f]])
            && int'(ds.ahead[f]) == int'(held[f]) + int'(in_flight[f])));

    // the descriptors kept behind the next read pick and the queue heads
    read_behind :
    assert property (@(posedge clk) !(rst_n && started)
        || ds.count[RD][f] <= 9'(ds.ahead[f]) + 9'd1
        || ds.after_rd[f] == ds.next[ds.next_rd[f]]);

    head_behind :
    assert property (@(posedge clk) !(rst_n && started)
        || ((ds.count[RD][f] <= 9'd1 || ds.second[RD][f] == ds.next[ds.head[RD][f]])
            && (ds.count[WR][f] <= 9'd1 || ds.second[WR][f] == ds.next[ds.head[WR][f]])));

    // flags registered a cycle ahead of the pick
    pick_flags :
    assert property (@(posedge clk) !(rst_n && started)
        || (ds.filled[RD][f] == (ds.count[RD][f] != '0)
            && ds.filled[WR][f] == (ds.count[WR][f] != '0)
            && ds.rd_urgent[f] == (ds.ahead[f] == '0 && ds.count[RD][f] != '0
                                   && (ds.stopped[f] || ds.head_late[RD][f]))));
  end

  // ==========================================================================
  // Cover
  // ==========================================================================

  // reached: a counted read picked while the engine holds an older head of
  // its function
  read_ahead_counted :
  cover property (@(posedge clk) rst_n && started && rd_pick_valid && pick_counted
      && held[FIDX_W'(pick_func)] != '0);

  // reached: a head handed over untranslated with the count of a hit that
  // landed in the cycle it was taken
  raw_pick_counted :
  cover property (@(posedge clk) rst_n && started && picked && !pick_xdone && pick_counted);

endmodule
