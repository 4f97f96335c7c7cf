// ============================================================================
// ebl_cpl_buf_order.sv : read order lists per AXI ID
// ============================================================================

module ebl_cpl_buf_order
  import ebl_pkg::*;
#(
    parameter int DONE_SRCS = SEGS + 1,
    parameter int IDS       = 1 << DMA_ID_W
) (
    input logic clk,
    input logic rst_n,

    // Slot linked at ID tail
    input logic                open_valid,
    input logic [  SLOT_W-1:0] open_slot,
    input logic [DMA_ID_W-1:0] open_id,

    // slot reserved or answered whole
    input logic                      arm_valid,
    input logic [        SLOT_W-1:0] arm_slot,
    input logic [BURST_CHUNKS_W-1:0] arm_chunks,
    input logic                      arm_error,

    // chunks finished, complete or retired
    input logic [DONE_SRCS-1:0]             done,
    input logic [DONE_SRCS-1:0][SLOT_W-1:0] done_slot,

    // slot handed to the drain
    input  logic                      pick_ready,
    output logic                      pick_valid,
    output logic [        SLOT_W-1:0] pick_slot,
    output logic [BURST_CHUNKS_W-1:0] pick_chunks,
    output logic                      pick_error
);

  localparam int DONE_CNT_W = $clog2(DONE_SRCS + 1);

  // ==========================================================================
  // Slot state
  // ==========================================================================

  logic [RD_SLOTS-1:0]                     slot_head;
  logic [RD_SLOTS-1:0]                     slot_armed;
  logic [RD_SLOTS-1:0]                     slot_error;
  logic [RD_SLOTS-1:0][BURST_CHUNKS_W-1:0] slot_chunks;
  logic [RD_SLOTS-1:0][BURST_CHUNKS_W-1:0] slot_done;
  logic [RD_SLOTS-1:0][      DMA_ID_W-1:0] slot_id;
  logic [RD_SLOTS-1:0][        SLOT_W-1:0] slot_next;
  logic [     IDS-1:0][        SLOT_W-1:0] id_tail;
  logic [     IDS-1:0]                     id_busy;
  logic [RD_SLOTS-1:0]                     ready_q;

  // ==========================================================================
  // Pick, in rounds of the heads that were ready when the round began
  // ==========================================================================

  logic [RD_SLOTS-1:0]                     pick_req;
  // Only the index is used and the one-hot grant is left unconnected.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RD_SLOTS-1:0]                     pick_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    pick_found;
  logic [  SLOT_W-1:0]                     pick_idx;
  logic                                    pick_take;
  logic [RD_SLOTS-1:0]                     eligible;
  logic [RD_SLOTS-1:0]                     round_q;
  logic [RD_SLOTS-1:0]                     round_left;
  logic                                    round_over;
  logic                                    round_start;
  logic                                    round_idle_q;

  // ready_q is a cycle old. The head bit masks a slot picked last cycle and
  // the armed bit one opened again last cycle.
  assign eligible = ready_q & slot_head & slot_armed;

  // A round holds every slot that was ready when it began and serves each as
  // it reaches the head of its ID, so no slot waits for a later one.
  assign round_left  = round_q & eligible;
  assign round_over  = (round_left == '0);
  assign round_start = round_over && pick_ready && (eligible != '0);

  // The pick sees only the registered idle flag, to keep the round's end off
  // the arbiter. Back-to-back rounds cost one cycle without a pick.
  assign pick_req = eligible & (round_idle_q ? '1 : round_q) & {RD_SLOTS{pick_ready}};

  // The slot picked as a round begins also joins it, which is harmless
  // because that slot is no longer a head from the next cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_q      <= '0;
      round_idle_q <= 1'b1;
    end else begin
      round_idle_q <= round_over && !round_start;
      if (round_start) begin
        round_q <= ready_q & slot_armed;
      end else if (round_over) begin
        round_q <= '0;
      end
      if (open_valid) begin
        round_q[open_slot] <= 1'b0;
      end
    end
  end

  ebl_rr_arb #(
      .N(RD_SLOTS)
  ) u_pick_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (pick_req),
      .advance  (pick_take),
      .gnt      (pick_gnt),
      .gnt_valid(pick_found),
      .gnt_idx  (pick_idx)
  );

  assign pick_take = pick_found;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= pick_take;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      pick_slot   <= pick_idx;
      pick_chunks <= slot_chunks[pick_idx];
      pick_error  <= slot_error[pick_idx];
    end
  end

  // ==========================================================================
  // List update, the picked slot leaves its ID the cycle after the pick
  // ==========================================================================

  logic [DMA_ID_W-1:0] pop_id;
  logic                pop_last;
  logic                open_empty;

  assign pop_id     = slot_id[pick_slot];
  assign pop_last   = (id_tail[pop_id] == pick_slot);
  assign open_empty = !id_busy[open_id] || (pick_valid && pop_last && pop_id == open_id);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_head <= '0;
      id_busy   <= '0;
    end else begin
      if (pick_take) begin
        slot_head[pick_idx] <= 1'b0;
      end
      if (pick_valid) begin
        if (pop_last) begin
          id_busy[pop_id] <= 1'b0;
        end else begin
          slot_head[slot_next[pick_slot]] <= 1'b1;
        end
      end
      if (open_valid) begin
        id_busy[open_id] <= 1'b1;
        if (open_empty) begin
          slot_head[open_slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open_valid) begin
      slot_id[open_slot] <= open_id;
      id_tail[open_id]   <= open_slot;
      if (!open_empty) begin
        slot_next[id_tail[open_id]] <= open_slot;
      end
    end
  end

  // ==========================================================================
  // Chunk counts
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_armed  <= '0;
      slot_error  <= '0;
      slot_chunks <= '0;
      slot_done   <= '0;
      ready_q     <= '0;
    end else begin
      // Sources that finish tags of one slot in one cycle add up.
      for (int e = 0; e < DONE_SRCS; e++) begin
        logic [DONE_CNT_W-1:0] hits;

        hits = '0;
        for (int o = 0; o < DONE_SRCS; o++) begin
          if (done[o] && done_slot[o] == done_slot[e]) begin
            hits = hits + 1'b1;
          end
        end
        if (done[e]) begin
          slot_done[done_slot[e]] <= slot_done[done_slot[e]] + BURST_CHUNKS_W'(hits);
        end
      end

      if (open_valid) begin
        slot_armed[open_slot] <= 1'b0;
        slot_error[open_slot] <= 1'b0;
        slot_done[open_slot]  <= '0;
      end
      if (arm_valid) begin
        slot_armed[arm_slot]  <= 1'b1;
        slot_error[arm_slot]  <= arm_error;
        slot_chunks[arm_slot] <= arm_error ? '0 : arm_chunks;
      end

      for (int s = 0; s < RD_SLOTS; s++) begin
        ready_q[s] <= slot_armed[s] && (slot_error[s] || slot_done[s] == slot_chunks[s]);
      end
    end
  end

endmodule
