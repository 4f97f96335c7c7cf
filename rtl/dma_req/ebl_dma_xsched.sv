// ============================================================================
// ebl_dma_xsched.sv : translation scheduler over function lists
// ============================================================================

module ebl_dma_xsched
  import ebl_pkg::*;
  import ebl_dma_pkg::*;
#(
    parameter int NF         = 33,
    parameter int XRES_W     = 45,
    parameter int NUM_DESCS  = DESC_NUM,
    parameter int DESC_IDX_W = (NUM_DESCS > 1) ? $clog2(NUM_DESCS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NF-1:0] quiesce,

    // accepted descriptors
    input logic                  acc_valid,
    input logic [DESC_IDX_W-1:0] acc_desc,
    input logic [    FUNC_W-1:0] acc_func,
    input logic                  acc_write,
    input logic                  acc_err,
    input logic [   PASID_W-1:0] acc_pasid,
    input logic [     VPN_W-1:0] acc_vpn,

    // descriptors that left their queue
    input logic [XLATE_LANES-1:0]                 ret_valid,
    input logic [XLATE_LANES-1:0][DESC_IDX_W-1:0] ret_desc,

    // lookups to the TLB
    output logic                                                req_valid,
    output logic              [ DESC_IDX_W-1:0]                 req_desc,
    output logic              [     FUNC_W-1:0]                 req_func,
    output logic              [    PASID_W-1:0]                 req_pasid,
    output logic              [      VPN_W-1:0]                 req_vpn,
    output logic                                                req_write,
    input  logic              [XLATE_LANES-1:0]                 rsp_valid,
    input  logic              [XLATE_LANES-1:0][DESC_IDX_W-1:0] rsp_desc,
    input  ebl_xlate_status_e [XLATE_LANES-1:0]                 rsp_status,
    input  logic              [XLATE_LANES-1:0][     PFN_W-1:0] rsp_pfn,
    input  logic              [XLATE_LANES-1:0]                 rsp_ns,
    input  ebl_fault_e        [XLATE_LANES-1:0]                 rsp_fault,
    input  logic              [XLATE_LANES-1:0]                 rsp_epoch,
    output logic                                                cancel_valid,
    output logic              [ DESC_IDX_W-1:0]                 cancel_desc,
    input  logic              [         NF-1:0]                 miss_full,

    // results into the descriptors
    output logic [XLATE_LANES-1:0]                 res_valid,
    output logic [XLATE_LANES-1:0][DESC_IDX_W-1:0] res_desc,
    output logic [XLATE_LANES-1:0]                 res_hit,
    output logic [XLATE_LANES-1:0]                 res_epoch,
    output logic [XLATE_LANES-1:0][    XRES_W-1:0] res_data,
    output logic [  NUM_DESCS-1:0]                 x_done,
    output logic [  NUM_DESCS-1:0]                 x_idle,

    // Lookups in the TLB
    output logic [LOOK_STAGES-1:0]             look_valid,
    output logic [LOOK_STAGES-1:0][FUNC_W-1:0] look_func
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
  // Lookup state per descriptor
  // ==========================================================================

  typedef enum logic [2:0] {
    XS_NONE,
    XS_QUEUED,
    XS_LOOKUP,
    XS_PARKED,
    XS_DONE,
    XS_CANCEL
  } xstate_e;

  localparam int SREQ_W = PASID_W + VPN_W + 1;

  xstate_e [NUM_DESCS-1:0]                 xstate;
  logic    [NUM_DESCS-1:0]                 dead;
  logic    [NUM_DESCS-1:0][DESC_IDX_W-1:0] unext;

  for (genvar d = 0; d < NUM_DESCS; d++) begin : g_xflags
    assign x_done[d] = (xstate[d] == XS_DONE);
    assign x_idle[d] = (xstate[d] == XS_NONE) || (xstate[d] == XS_DONE);
  end

  // ==========================================================================
  // Untranslated lists
  // ==========================================================================

  logic [        NF-1:0][  DESC_IDX_W-1:0] uhead;
  logic [        NF-1:0][  DESC_IDX_W-1:0] utail;
  logic [        NF-1:0][DESC_COUNT_W-1:0] ucount;
  logic [        NF-1:0]                   ucand;
  logic                                    pick_valid;
  logic [    FUNC_W-1:0]                   pick_func;
  logic [DESC_IDX_W-1:0]                   pick_desc;
  logic [    FIDX_W-1:0]                   pick_index;

  assign pick_func = FUNC_W'(pick_index);
  logic pick_drop;

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      ucand[f] = (ucount[f] != '0) && (!miss_full[f] || quiesce[f]);
    end
  end

  // Unused library outputs
  /* verilator lint_off PINCONNECTEMPTY */
  ebl_rr_arb #(
      .N(NF)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ucand),
      .advance  (1'b1),
      .gnt      (),
      .gnt_valid(pick_valid),
      .gnt_idx  (pick_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign pick_desc = uhead[fi(pick_func)];
  assign pick_drop = dead[pick_desc] || fbit(quiesce, pick_func);

  // New descriptors, then retries
  logic                  push_new;
  logic                  push_retry;
  logic [    FUNC_W-1:0] retry_func;
  logic [DESC_IDX_W-1:0] retry_desc;
  logic                  retry_valid;
  logic [    FUNC_W-1:0] retry_func_q;
  logic [DESC_IDX_W-1:0] retry_desc_q;

  assign push_new = acc_valid && !acc_err;

  // The retry link and the tail link are the two writes of the link array a
  // cycle. They are worked out once, for the function of each push, so that
  // no per-function loop writes the array.
  logic [    FIDX_W-1:0] retry_index;
  logic [    FIDX_W-1:0] acc_index;
  logic                  retry_pop;
  logic                  retry_first;
  logic                  retry_rest;
  logic [DESC_IDX_W-1:0] retry_head;
  logic [DESC_IDX_W-1:0] retry_link;
  logic                  acc_pop;
  logic                  acc_rest;

  always_comb begin
    retry_index = fi(retry_func_q);
    acc_index   = fi(acc_func);
    retry_pop   = pick_valid && pick_func == retry_func_q;
    retry_first = push_new && acc_func == retry_func_q;
    retry_rest  = ucount[retry_index] != DESC_COUNT_W'(retry_pop);
    retry_head  = uhead[retry_index];
    retry_link  = !retry_rest ? acc_desc : (retry_pop ? unext[retry_head] : retry_head);
    acc_pop     = pick_valid && pick_func == acc_func;
    acc_rest    = ucount[acc_index] != DESC_COUNT_W'(acc_pop);
  end

  always_ff @(posedge clk) begin
    if (rst_n && retry_valid && (retry_rest || retry_first)) begin
      unext[retry_desc_q] <= retry_link;
    end
    if (rst_n && push_new && acc_rest) begin
      unext[utail[acc_index]] <= acc_desc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ucount <= '0;
    end else begin
      for (int f = 0; f < NF; f++) begin
        logic                    popping;
        logic                    first;
        logic                    second;
        logic [DESC_COUNT_W-1:0] remain;
        popping = pick_valid && pick_func == FUNC_W'(f);
        first   = push_new && acc_func == FUNC_W'(f);
        second  = retry_valid && retry_func_q == FUNC_W'(f);
        remain  = ucount[f] - DESC_COUNT_W'(popping);
        ucount[f] <= remain + DESC_COUNT_W'(first) + DESC_COUNT_W'(second);

        // A retry goes back to the front of its list.
        if (second) begin
          uhead[f] <= retry_desc_q;
        end else if (remain == '0) begin
          if (first) begin
            uhead[f] <= acc_desc;
          end
        end else if (popping) begin
          uhead[f] <= unext[uhead[f]];
        end

        // tail
        if (first) begin
          utail[f] <= acc_desc;
        end else if (second && remain == '0) begin
          utail[f] <= retry_desc_q;
        end
      end
    end
  end

  // ==========================================================================
  // Lookup pipeline
  // ==========================================================================

  logic                  q1_valid;
  logic [DESC_IDX_W-1:0] q1_desc;
  logic [    FUNC_W-1:0] q1_func;
  logic                  q2_valid;
  logic [DESC_IDX_W-1:0] q2_desc;
  logic [    FUNC_W-1:0] q2_func;
  logic                  q3_valid;
  logic [DESC_IDX_W-1:0] q3_desc;
  logic [    FUNC_W-1:0] q3_func;
  logic                  q3_lost;
  logic [    SREQ_W-1:0] sreq;

  ebl_ram_1r1w #(
      .WIDTH(SREQ_W),
      .DEPTH(NUM_DESCS)
  ) u_lookup_ram (
      .clk  (clk),
      .we   (acc_valid),
      .waddr(acc_desc),
      .wdata({acc_pasid, acc_vpn, acc_write}),
      .re   (pick_valid),
      .raddr(pick_desc),
      .rdata(sreq)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q1_valid <= 1'b0;
      q2_valid <= 1'b0;
      q3_valid <= 1'b0;
    end else begin
      q1_valid <= pick_valid && !pick_drop;
      q2_valid <= q1_valid;
      q3_valid <= q2_valid;
    end
  end

  always_ff @(posedge clk) begin
    q1_desc <= pick_desc;
    q1_func <= pick_func;
    q2_func <= q1_func;
    q3_func <= q2_func;
    q2_desc <= q1_desc;
    q3_desc <= q2_desc;
  end

  // The TLB drops the answer of a function in reset. Such a lookup is
  // cleared when its answer is due, so that its descriptor can be freed.
  assign q3_lost = q3_valid && !(rsp_valid[0] && rsp_desc[0] == q3_desc);

  assign req_valid = q1_valid;
  assign req_desc = q1_desc;
  assign req_func = q1_func;
  assign {req_pasid, req_vpn, req_write} = sreq;

  assign look_valid = {q3_valid, q2_valid, q1_valid};
  assign look_func = {q3_func, q2_func, q1_func};

  // ==========================================================================
  // Results
  // ==========================================================================

  logic [XLATE_LANES-1:0] rsp_live;
  logic [XLATE_LANES-1:0] rsp_final;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      rsp_live[k]  = rsp_valid[k]
                  && (xstate[rsp_desc[k]] == ((k == 0) ? XS_LOOKUP : XS_PARKED))
                  && !(cancel_valid && cancel_desc == rsp_desc[k]);
      rsp_final[k] = rsp_live[k] && (rsp_status[k] == XLATE_HIT || rsp_status[k] == XLATE_FAULT);
      res_valid[k] = rsp_final[k] && !dead[rsp_desc[k]];
      res_desc[k] = rsp_desc[k];
      res_hit[k] = (rsp_status[k] == XLATE_HIT);
      res_epoch[k] = rsp_epoch[k];
      res_data[k] = {rsp_pfn[k], rsp_ns[k], rsp_fault[k]};
    end
    push_retry = rsp_live[0] && rsp_status[0] == XLATE_RETRY && !dead[rsp_desc[0]];
    retry_desc = rsp_desc[0];
    retry_func = q3_func;
  end

  // The retry push is registered to keep the TLB response off the list
  // links. The descriptor stays queued in its state meanwhile, so nothing
  // can pick or free it in the cycle between.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_valid <= 1'b0;
    end else begin
      retry_valid <= push_retry;
    end
  end

  always_ff @(posedge clk) begin
    retry_func_q <= retry_func;
    retry_desc_q <= retry_desc;
  end

  // ==========================================================================
  // Cancels
  // ==========================================================================

  logic [ NUM_DESCS-1:0] cancel_cand;
  logic                  cancel_found;
  logic [DESC_IDX_W-1:0] cancel_pick;

  for (genvar d = 0; d < NUM_DESCS; d++) begin : g_cancel
    assign cancel_cand[d] = dead[d] && (xstate[d] == XS_PARKED);
  end

  ebl_ffs2 #(
      .N    (NUM_DESCS),
      .GROUP(16)
  ) u_cancel_ffs (
      .vec  (cancel_cand),
      .found(cancel_found),
      .idx  (cancel_pick)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_valid <= 1'b0;
    end else begin
      cancel_valid <= cancel_found;
    end
  end

  always_ff @(posedge clk) begin
    if (cancel_found) begin
      cancel_desc <= cancel_pick;
    end
  end

  // ==========================================================================
  // State update
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < NUM_DESCS; d++) begin
        xstate[d] <= XS_NONE;
      end
      dead <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (ret_valid[k]) begin
          dead[ret_desc[k]] <= 1'b1;
        end
      end
      if (acc_valid) begin
        dead[acc_desc]   <= 1'b0;
        xstate[acc_desc] <= acc_err ? XS_NONE : XS_QUEUED;
      end
      if (pick_valid) begin
        xstate[pick_desc] <= pick_drop ? XS_NONE : XS_LOOKUP;
      end

      if (q3_lost && xstate[q3_desc] == XS_LOOKUP) begin
        xstate[q3_desc] <= XS_NONE;
      end

      // Lane 0 answers every lookup, and lane 1 the parked ones.
      if (rsp_live[0]) begin
        unique case (rsp_status[0])
          XLATE_PARK:  xstate[rsp_desc[0]] <= XS_PARKED;
          XLATE_RETRY: xstate[rsp_desc[0]] <= dead[rsp_desc[0]] ? XS_NONE : XS_QUEUED;
          default:     xstate[rsp_desc[0]] <= dead[rsp_desc[0]] ? XS_NONE : XS_DONE;
        endcase
      end
      if (rsp_final[1]) begin
        xstate[rsp_desc[1]] <= dead[rsp_desc[1]] ? XS_NONE : XS_DONE;
      end

      // A cancelled lookup gets no result from the cycle after the cancel.
      if (cancel_found) begin
        xstate[cancel_pick] <= XS_CANCEL;
      end
      if (cancel_valid) begin
        xstate[cancel_desc] <= XS_NONE;
      end
    end
  end

endmodule
