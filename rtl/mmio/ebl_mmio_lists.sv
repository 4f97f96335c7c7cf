// ============================================================================
// ebl_mmio_lists.sv : host request lists per function in one store
// ============================================================================

module ebl_mmio_lists
  import ebl_pkg::*;
#(
    parameter int LISTS  = 34,
    parameter int DEPTH  = 16,
    parameter int CAP    = 4,
    parameter int LIDX_W = $clog2(LISTS),
    parameter int IDX_W  = $clog2(DEPTH),
    parameter int CAP_W  = $clog2(CAP + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                         push,
    input logic            [LIDX_W-1:0] push_list,
    input ebl_mmio_entry_t              push_entry,
    input logic                         pop,
    input logic            [ IDX_W-1:0] pop_idx,

    output ebl_mmio_entry_t [DEPTH-1:0]             entry,
    output logic            [DEPTH-1:0]             valid,
    output logic            [DEPTH-1:0]             head,
    output logic            [DEPTH-1:0]             after,
    output logic            [DEPTH-1:0][LIDX_W-1:0] list,
    output logic            [LISTS-1:0][ CAP_W-1:0] count,
    output logic                                    free_found,
    output logic            [IDX_W-1:0]             free_idx
);

  // ==========================================================================
  // Free entry
  // ==========================================================================

  ebl_ffs2 #(
      .N(DEPTH)
  ) u_free_ffs (
      .vec  (~valid),
      .found(free_found),
      .idx  (free_idx)
  );

  // ==========================================================================
  // Links
  // ==========================================================================

  logic [ DEPTH-1:0]            first;
  logic [ DEPTH-1:0][IDX_W-1:0] next;
  logic [ LISTS-1:0][IDX_W-1:0] tail;
  logic                         pop_last;
  logic [LIDX_W-1:0]            pop_list;
  logic                         join_head;

  // Reads by list number go through copies padded with zeros up to a power
  // of two, so that no list number reads past the end of the array, even
  // from a stale entry.
  localparam int SLOTS = 2 ** LIDX_W;

  logic [SLOTS-1:0][CAP_W-1:0] count_slot;
  logic [SLOTS-1:0][IDX_W-1:0] tail_slot;

  assign count_slot = (SLOTS * CAP_W)'(count);
  assign tail_slot  = (SLOTS * IDX_W)'(tail);

  assign pop_list  = list[pop_idx];
  assign pop_last  = count_slot[pop_list] == CAP_W'(1);
  assign join_head = (count_slot[push_list] == '0) || (pop && (pop_list == push_list) && pop_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      first <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (push && (free_idx == IDX_W'(e))) begin
          valid[e] <= 1'b1;
          first[e] <= join_head;
        end else if (pop && (pop_idx == IDX_W'(e))) begin
          valid[e] <= 1'b0;
          first[e] <= 1'b0;
        end else if (pop && !pop_last && (next[pop_idx] == IDX_W'(e))) begin
          first[e] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry[free_idx] <= push_entry;
      list[free_idx]  <= push_list;
      if (!join_head) begin
        next[tail_slot[push_list]] <= free_idx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      tail  <= '0;
    end else begin
      for (int l = 0; l < LISTS; l++) begin
        logic add;
        logic sub;
        add = push && (push_list == LIDX_W'(l));
        sub = pop && (pop_list == LIDX_W'(l));
        count[l] <= count[l] + CAP_W'(add) - CAP_W'(sub);
        if (add) begin
          tail[l] <= free_idx;
        end
      end
    end
  end

  assign head = valid & first;

  // Entry behind the one at pop_idx in its list
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      after[e] = valid[e] && !first[e] && (next[pop_idx] == IDX_W'(e))
                 && (list[e] == list[pop_idx]);
    end
  end

endmodule
