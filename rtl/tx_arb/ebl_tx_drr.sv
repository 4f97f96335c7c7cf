// ============================================================================
// ebl_tx_drr.sv : deficit round robin across functions
// ============================================================================

module ebl_tx_drr
  import ebl_pkg::*;
#(
    parameter int NF        = 33,
    parameter int WEIGHT_W  = 16,
    parameter int DEFICIT_W = 20,
    parameter int BYTES_W   = 13
) (
    input logic clk,
    input logic rst_n,

    input logic [NF-1:0][TX_SOURCES-1:0] rdy,
    input logic [NF-1:0]                 backlog,
    input logic [NF-1:0]                 pass,
    input logic [NF-1:0][  WEIGHT_W-1:0] weight,
    input logic [NF-1:0]                 flush,

    input logic               charge_valid,
    input logic [ FUNC_W-1:0] charge_func,
    input logic [BYTES_W-1:0] charge_bytes,

    input logic               refund_valid,
    input logic [ FUNC_W-1:0] refund_func,
    input logic [BYTES_W-1:0] refund_reserved,
    input logic [BYTES_W-1:0] refund_used,

    output logic                                 pick_valid,
    output logic [    FUNC_W-1:0]                pick_func,
    output logic [TX_SOURCES-1:0]                pick_source,
    output logic [        NF-1:0][DEFICIT_W-1:0] deficit
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  localparam int FUNC_IDX_W                   = (NF > 1) ? $clog2(NF) : 1;
  localparam int SRC_IDX_W                    = $clog2(TX_SOURCES);
  localparam int HOLD_W                       = 5;
  localparam int DEBT_BYTES                   = 16384;
  localparam logic [DEFICIT_W-1:0] DEBT_LIMIT = -DEFICIT_W'(DEBT_BYTES);

  function automatic logic in_deep_debt(input logic [DEFICIT_W-1:0] value);
    return $signed(value) < $signed(DEBT_LIMIT);
  endfunction

  logic [        NF-1:0]                 busy;
  logic [        NF-1:0]                 in_credit;
  logic [        NF-1:0]                 eligible;
  logic [        NF-1:0]                 owed;
  logic [        NF-1:0][    HOLD_W-1:0] hold_q;
  logic [        NF-1:0]                 had_work;
  logic [        NF-1:0]                 candidates;
  logic [        NF-1:0]                 func_gnt;
  logic [FUNC_IDX_W-1:0]                 func_idx;
  logic [        NF-1:0][TX_SOURCES-1:0] source_gnt;
  logic [        NF-1:0]                 unused_source_valid;
  logic [        NF-1:0][ SRC_IDX_W-1:0] unused_source_idx;

  logic [        NF-1:0][ DEFICIT_W-1:0] deficit_next;
  logic                                  replenish_q;
  logic                                  refund_q;
  logic [    FUNC_W-1:0]                 refund_func_q;
  logic [ DEFICIT_W-1:0]                 refund_bytes_q;

  // ==========================================================================
  // Function pick
  // ==========================================================================

  // Functions in credit, and functions with a pass for a gated class, go
  // first. When none of them has work, another function is served, every
  // deficit is replenished and the next cycle waits for the new deficits.
  // Work is judged on the backlog rather than the masked requests, because a
  // function whose writes wait for credits would otherwise hand its turn to
  // functions that have spent their quantum.
  always_comb begin
    for (int f = 0; f < NF; f++) begin
      busy[f]      = |rdy[f];
      in_credit[f] = !deficit[f][DEFICIT_W-1];
    end
  end

  // A source drops its ready for a few cycles between TLPs, so the backlog
  // is held for 31 cycles after it falls. Otherwise the gap would end the
  // round and the function would lose what is left of its deficit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else begin
      for (int f = 0; f < NF; f++) begin
        if (backlog[f]) begin
          hold_q[f] <= '1;
        end else if (hold_q[f] != '0) begin
          hold_q[f] <= hold_q[f] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      had_work[f] = backlog[f] || (hold_q[f] != '0);
    end
  end

  assign eligible   = busy & (in_credit | pass);
  assign owed       = had_work & in_credit;
  assign candidates = (|owed) ? eligible : (replenish_q ? '0 : busy);

  ebl_rr_arb #(
      .N(NF)
  ) u_func_rr (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (candidates),
      .advance  (1'b1),
      .gnt      (func_gnt),
      .gnt_valid(pick_valid),
      .gnt_idx  (func_idx)
  );

  assign pick_func = FUNC_W'(func_idx);

  // ==========================================================================
  // Source pick inside each function
  // ==========================================================================

  for (genvar f = 0; f < NF; f++) begin : g_source_rr
    ebl_rr_arb #(
        .N(TX_SOURCES)
    ) u_source_rr (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (rdy[f]),
        .advance  (func_gnt[f]),
        .gnt      (source_gnt[f]),
        .gnt_valid(unused_source_valid[f]),
        .gnt_idx  (unused_source_idx[f])
    );
  end

  always_comb begin
    pick_source = '0;
    for (int f = 0; f < NF; f++) begin
      if (func_gnt[f]) begin
        pick_source |= source_gnt[f];
      end
    end
  end

  // ==========================================================================
  // Deficits
  // ==========================================================================

  // The charge is the pick's reservation, registered by the caller, so the
  // deficit holds it two cycles after the pick. The acceptance refunds what
  // the TLP did not use.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replenish_q    <= 1'b0;
      refund_q       <= 1'b0;
      refund_func_q  <= '0;
      refund_bytes_q <= '0;
    end else begin
      replenish_q    <= (|busy) && !(|owed) && !replenish_q;
      refund_q       <= refund_valid;
      refund_func_q  <= refund_func;
      refund_bytes_q <= DEFICIT_W'(refund_reserved) - DEFICIT_W'(refund_used);
    end
  end

  // A replenish tops up a function in credit to twice its weight at most, so
  // an idle function saves up two rounds and a busy one keeps what it had
  // left when its source stalled. A debt deeper than four of the largest TLPs
  // is cut back first, because a function served alone with a weight below
  // its TLP size would otherwise be shut out for long once others have work.
  always_comb begin
    for (int f = 0; f < NF; f++) begin
      logic [DEFICIT_W-1:0] kept;
      logic                 saved_round;
      kept            = in_deep_debt(deficit[f]) ? DEBT_LIMIT : deficit[f];
      saved_round     = in_credit[f] && (deficit[f] >= DEFICIT_W'(weight[f]));
      deficit_next[f] = deficit[f];
      if (replenish_q) begin
        deficit_next[f] = saved_round ? DEFICIT_W'({weight[f], 1'b0}) : kept + DEFICIT_W'(weight[f]);
      end
      if (charge_valid && charge_func == FUNC_W'(f)) begin
        deficit_next[f] = deficit_next[f] - DEFICIT_W'(charge_bytes);
      end
      if (refund_q && refund_func_q == FUNC_W'(f)) begin
        deficit_next[f] = deficit_next[f] + refund_bytes_q;
      end
      if (flush[f]) begin
        deficit_next[f] = DEFICIT_W'(weight[f]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < NF; f++) begin
        deficit[f] <= DEFICIT_W'(DRR_WEIGHT_RESET);
      end
    end else begin
      deficit <= deficit_next;
    end
  end

endmodule
