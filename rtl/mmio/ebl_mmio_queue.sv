// ============================================================================
// ebl_mmio_queue.sv : posted and non-posted host request queues
// ============================================================================

module ebl_mmio_queue
  import ebl_pkg::*;
#(
    parameter int NF = 33
) (
    input  logic                     clk,
    input  logic                     rst_n,
           ebl_hreq_if.dst           hreq,
    input  logic                     at_head,
    input  logic                     queue_pop,
    output ebl_mmio_entry_t          head,
    output logic                     head_valid,
    output logic                     head_from_np,
    output logic            [NF-1:0] queued
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int QUEUE_DEPTH = 16;
  localparam int QCOUNT_W    = $clog2(QUEUE_DEPTH + 1);
  localparam int NP_DEPTH    = 16;
  localparam int NP_COUNT_W  = $clog2(NP_DEPTH + 1);
  // Non-posted requests that can still arrive after np_ready falls: those
  // the parser holds (at most 9) and the function manager's register.
  localparam int NP_UPSTREAM = 10;
  localparam int SEQ_W       = QCOUNT_W + 1;

  typedef ebl_mmio_entry_t entry_t;

  // A non-posted request waits for the posted requests that came before it.
  typedef struct packed {
    logic [SEQ_W-1:0] posted_seq;
    entry_t           entry;
  } np_entry_t;

  // ==========================================================================
  // Queues
  // ==========================================================================

  logic                       run;
  entry_t                     in_entry;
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

  // ==========================================================================
  // Entries per function, for the reset acknowledge
  // ==========================================================================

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

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      queued[f] = queued_live[f] != '0;
    end
  end

  // ==========================================================================
  // Head selection
  // ==========================================================================

  // Posted requests pass a non-posted one that has to wait, so a stalled
  // read never holds writes back. Non-posted requests keep their order and
  // never pass an older posted request.
  assign np_turn = !np_empty && (np_head.posted_seq == posted_popped);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serving_np_q <= 1'b0;
    end else if (at_head) begin
      serving_np_q <= np_turn;
    end
  end

  assign head_from_np = at_head ? np_turn : serving_np_q;
  assign head         = head_from_np ? np_head.entry : posted_head;
  assign head_valid   = head_from_np || !posted_empty;
  assign posted_pop   = queue_pop && !head_from_np;
  assign np_pop       = queue_pop && head_from_np;

  logic unused_hreq;
  assign unused_hreq = ^{hreq.bar, hreq.hdr};

endmodule
