// ============================================================================
// ebl_mmio_queue.sv : posted lists per function and non-posted queue
// ============================================================================

module ebl_mmio_queue
  import ebl_pkg::*;
#(
    parameter int NF           = 33,
    parameter int POSTED_DEPTH = 16,
    parameter int POSTED_CAP   = 4,
    parameter int HOLD_LIMIT   = 256,
    parameter int PIDX_W       = $clog2(POSTED_DEPTH),
    parameter int NP_DEPTH     = 16,
    parameter int NP_IDX_W     = $clog2(NP_DEPTH)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic           [NF-1:0] quiesce,
          ebl_hreq_if.dst          hreq,

    // Posted store
    output ebl_mmio_entry_t [POSTED_DEPTH-1:0] posted_entry,
    output logic            [POSTED_DEPTH-1:0] posted_head,
    output logic            [POSTED_DEPTH-1:0] posted_after,
    input  logic            [POSTED_DEPTH-1:0] posted_stuck,
    input  logic                               posted_pop,
    input  logic            [      PIDX_W-1:0] posted_pop_idx,
    output logic                               arrive_drop,
    output logic            [      FUNC_W-1:0] arrive_drop_func,

    // Non-posted store
    output ebl_mmio_entry_t [NP_DEPTH-1:0] np_entry,
    output logic            [NP_DEPTH-1:0] np_head,
    output logic            [NP_DEPTH-1:0] np_after,
    output logic            [NP_DEPTH-1:0] np_answer_head,
    output logic            [        NF:0] np_mark,
    input  logic                           np_pop,
    input  logic                           np_pop_answer,
    input  logic            [NP_IDX_W-1:0] np_pop_idx,

    output logic [NF-1:0] queued
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // One list per function and one for the function numbers above NF.
  localparam int LISTS = NF + 1;
  localparam int LIDX_W = $clog2(LISTS);
  // Reads by list number go through copies padded with zeros up to a power
  // of two, so that no list number reads past the end of an array.
  localparam int SLOTS = 2 ** LIDX_W;
  localparam int CAP_W = $clog2(POSTED_CAP + 1);
  localparam int NP_COUNT_W = $clog2(NP_DEPTH + 1);
  // Non-posted requests that can still arrive after np_ready falls: those
  // the parser holds (at most 9) and the function manager's register.
  localparam int NP_UPSTREAM = 10;

  typedef ebl_mmio_entry_t entry_t;

  function automatic logic [LIDX_W-1:0] list_of(input logic [FUNC_W-1:0] number);
    return (int'(number) < NF) ? LIDX_W'(number) : LIDX_W'(NF);
  endfunction

  // ==========================================================================
  // Arrival
  // ==========================================================================

  logic                                  run;
  entry_t                                in_entry;
  logic                                  in_np;
  logic   [      LIDX_W-1:0]             in_list;

  logic   [POSTED_DEPTH-1:0]             posted_valid;
  logic   [POSTED_DEPTH-1:0][LIDX_W-1:0] posted_list;
  logic   [       LISTS-1:0][ CAP_W-1:0] list_count;

  logic                                  at_cap;
  logic                                  in_stuck;
  logic                                  store_full;
  logic                                  free_found;
  logic   [      PIDX_W-1:0]             free_idx;
  logic                                  posted_store;
  logic                                  np_full;
  logic                                  np_push;

  assign in_np   = (hreq.kind == HREQ_MRD) || (hreq.kind == HREQ_NP_UR);
  assign in_list = list_of(hreq.func);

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

  // A request of a function at its cap waits while the function's oldest
  // request drains. If that one is a window write without room for
  // HOLD_LIMIT cycles, the request is dropped, and so is every further one
  // that finds the function at its cap behind such a write, until all its
  // posted requests have left. A GPU unit that stops answering so holds back
  // the other functions once, for HOLD_LIMIT cycles.
  localparam int HOLD_W = $clog2(HOLD_LIMIT + 1);

  logic [ LISTS-1:0]            dropping;
  logic [ SLOTS-1:0]            dropping_slot;
  logic [ SLOTS-1:0][CAP_W-1:0] count_slot;
  logic [HOLD_W-1:0]            hold_count;
  logic                         held;
  logic                         hold_over;

  assign dropping_slot = SLOTS'(dropping);
  assign count_slot    = (SLOTS * CAP_W)'(list_count);

  always_comb begin
    in_stuck = 1'b0;
    for (int e = 0; e < POSTED_DEPTH; e++) begin
      if (posted_stuck[e] && (posted_list[e] == in_list)) begin
        in_stuck = 1'b1;
      end
    end
  end

  assign at_cap = count_slot[in_list] == CAP_W'(POSTED_CAP);
  assign store_full = !free_found;
  assign held = hreq.valid && !in_np && at_cap && in_stuck && !dropping_slot[in_list];
  assign hold_over = hold_count == HOLD_W'(HOLD_LIMIT);
  assign hreq.ready   = run && (in_np ? !np_full
                                      : (at_cap ? (in_stuck && (dropping_slot[in_list] || hold_over))
                                                : !store_full));
  assign posted_store = hreq.valid && hreq.ready && !in_np && !at_cap;
  assign arrive_drop = hreq.valid && hreq.ready && !in_np && at_cap;
  assign np_push = hreq.valid && hreq.ready && in_np;

  assign arrive_drop_func = hreq.func;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count <= '0;
    end else if (held && !hold_over) begin
      hold_count <= hold_count + 1'b1;
    end else begin
      hold_count <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropping <= '0;
    end else begin
      for (int l = 0; l < LISTS; l++) begin
        if (list_count[l] == '0) begin
          dropping[l] <= 1'b0;
        end else if (arrive_drop && (in_list == LIDX_W'(l))) begin
          dropping[l] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Posted lists
  // ==========================================================================

  ebl_mmio_lists #(
      .LISTS (LISTS),
      .DEPTH (POSTED_DEPTH),
      .CAP   (POSTED_CAP),
      .LIDX_W(LIDX_W),
      .IDX_W (PIDX_W),
      .CAP_W (CAP_W)
  ) u_posted (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (posted_store),
      .push_list (in_list),
      .push_entry(in_entry),
      .pop       (posted_pop),
      .pop_idx   (posted_pop_idx),
      .entry     (posted_entry),
      .valid     (posted_valid),
      .head      (posted_head),
      .after     (posted_after),
      .list      (posted_list),
      .count     (list_count),
      .free_found(free_found),
      .free_idx  (free_idx)
  );

  // ==========================================================================
  // Non-posted lists
  // ==========================================================================

  // Non-posted requests keep their order within their function and never
  // pass an older posted request of it. Each entry keeps a mask of the
  // posted entries of its function that were stored when it arrived, and a
  // bit is cleared when that entry leaves. A list head whose mask is clear
  // has no older posted request of its function left.
  localparam int NP_CAP_W = $clog2(NP_DEPTH + 1);

  entry_t [    NP_DEPTH-1:0]                   np_store;
  logic   [    NP_DEPTH-1:0]                   np_first;
  logic   [    NP_DEPTH-1:0]                   np_second;
  logic   [    NP_DEPTH-1:0]                   np_used;
  logic   [    NP_DEPTH-1:0][      LIDX_W-1:0] np_list;
  logic   [       LISTS-1:0][    NP_CAP_W-1:0] np_list_count;
  logic   [    NP_DEPTH-1:0][POSTED_DEPTH-1:0] np_mask;
  logic                                        np_free_found;
  logic   [    NP_IDX_W-1:0]                   np_free_idx;
  logic   [  NP_COUNT_W-1:0]                   np_count;
  logic   [POSTED_DEPTH-1:0]                   in_older;
  int                                          np_next;

  ebl_mmio_lists #(
      .LISTS (LISTS),
      .DEPTH (NP_DEPTH),
      .CAP   (NP_DEPTH),
      .LIDX_W(LIDX_W),
      .IDX_W (NP_IDX_W),
      .CAP_W (NP_CAP_W)
  ) u_np (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (np_push),
      .push_list (in_list),
      .push_entry(in_entry),
      .pop       (np_pop),
      .pop_idx   (np_pop_idx),
      .entry     (np_store),
      .valid     (np_used),
      .head      (np_first),
      .after     (np_second),
      .list      (np_list),
      .count     (np_list_count),
      .free_found(np_free_found),
      .free_idx  (np_free_idx)
  );

  assign np_next = int'(np_count) + int'(np_push) - int'(np_pop);
  assign np_full = !np_free_found;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run           <= 1'b0;
      hreq.np_ready <= 1'b0;
      np_count      <= '0;
    end else begin
      run           <= 1'b1;
      hreq.np_ready <= run && ((NP_DEPTH - np_next) > NP_UPSTREAM);
      np_count      <= NP_COUNT_W'(np_next);
    end
  end

  always_comb begin
    for (int e = 0; e < POSTED_DEPTH; e++) begin
      in_older[e] = posted_valid[e] && (posted_list[e] == in_list)
                    && !(posted_pop && (posted_pop_idx == PIDX_W'(e)));
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < NP_DEPTH; n++) begin
      if (np_push && (np_free_idx == NP_IDX_W'(n))) begin
        np_mask[n] <= in_older;
      end else if (posted_pop) begin
        np_mask[n][posted_pop_idx] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NP_DEPTH; n++) begin
      np_head[n]  = np_first[n] && (np_mask[n] == '0);
      np_after[n] = np_second[n] && (np_mask[n] == '0);
    end
  end

  assign np_entry = np_store;

  // ==========================================================================
  // Hold limit of non-posted requests
  // ==========================================================================

  // The oldest request of a function ages while older posted requests of its
  // function are left and np_ready is low. At HOLD_LIMIT the function is
  // marked, and while it is marked its oldest request that cannot leave is
  // answered at once. The mark clears when a request of the function leaves
  // the normal way, or at its reset.
  localparam int AGE_W = $clog2(HOLD_LIMIT + 1);

  logic                           np_crowded;
  logic [NP_DEPTH-1:0]            np_blocked;
  logic [NP_DEPTH-1:0][AGE_W-1:0] np_age;
  logic [NP_DEPTH-1:0]            np_due;
  logic [NP_DEPTH-1:0]            np_marked;
  logic [   LISTS-1:0]            mark_set;
  logic [   LISTS-1:0]            mark_clear;
  logic [   SLOTS-1:0]            mark_slot;

  assign mark_slot = SLOTS'(np_mark);

  assign np_crowded = (NP_DEPTH - int'(np_count)) <= NP_UPSTREAM;

  // An entry is due from the edge at which its age reaches the limit.
  always_comb begin
    for (int n = 0; n < NP_DEPTH; n++) begin
      np_blocked[n] = np_mask[n] != '0;
      np_due[n]     = np_first[n] && np_blocked[n]
                      && ((np_age[n] == AGE_W'(HOLD_LIMIT))
                          || (np_crowded && (np_age[n] == AGE_W'(HOLD_LIMIT - 1))));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      np_age <= '0;
    end else begin
      for (int n = 0; n < NP_DEPTH; n++) begin
        if (np_push && (np_free_idx == NP_IDX_W'(n))) begin
          np_age[n] <= '0;
        end else if (np_first[n] && np_blocked[n] && np_crowded
                     && (np_age[n] != AGE_W'(HOLD_LIMIT))) begin
          np_age[n] <= np_age[n] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LISTS; l++) begin
      mark_set[l]   = 1'b0;
      mark_clear[l] = np_pop && !np_pop_answer && (np_list[np_pop_idx] == LIDX_W'(l));
      if (l < NF) begin
        mark_clear[l] = mark_clear[l] || quiesce[l];
      end
      for (int n = 0; n < NP_DEPTH; n++) begin
        if (np_due[n] && (np_list[n] == LIDX_W'(l))) begin
          mark_set[l] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      np_mark <= '0;
    end else begin
      for (int l = 0; l < LISTS; l++) begin
        if (mark_clear[l]) begin
          np_mark[l] <= 1'b0;
        end else if (mark_set[l]) begin
          np_mark[l] <= 1'b1;
        end
      end
    end
  end

  // Each entry keeps a copy of its list's mark, to keep the lookup by list
  // off the pick path. The copy ignores a clear for one cycle, so the
  // dispatch stage checks the mark itself.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      np_marked <= '0;
    end else begin
      for (int n = 0; n < NP_DEPTH; n++) begin
        if (np_push && (np_free_idx == NP_IDX_W'(n))) begin
          np_marked[n] <= mark_slot[in_list];
        end else begin
          np_marked[n] <= mark_slot[np_list[n]] || np_due[n];
        end
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NP_DEPTH; n++) begin
      np_answer_head[n] = np_first[n] && np_blocked[n] && np_marked[n];
    end
  end

  // ==========================================================================
  // Requests per function, for the reset acknowledge
  // ==========================================================================

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      queued[f] = (list_count[f] != '0) || (np_list_count[f] != '0);
    end
  end

  logic unused_hreq;
  assign unused_hreq = ^{np_used, np_list, free_idx, hreq.bar, hreq.hdr, hreq.seen, hreq.seen_func, hreq.gone, hreq.gone_func};

endmodule
