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
    input logic [NF-1:0][  WEIGHT_W-1:0] weight,
    input logic [NF-1:0]                 flush,

    input logic               charge_valid,
    input logic [ FUNC_W-1:0] charge_func,
    input logic [BYTES_W-1:0] charge_bytes,

    output logic                                 pick_valid,
    output logic [    FUNC_W-1:0]                pick_func,
    output logic [TX_SOURCES-1:0]                pick_source,
    output logic [        NF-1:0][DEFICIT_W-1:0] deficit
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  localparam int FUNC_IDX_W = (NF > 1) ? $clog2(NF) : 1;
  localparam int SRC_IDX_W = $clog2(TX_SOURCES);

  logic [        NF-1:0]                 busy;
  logic [        NF-1:0]                 in_credit;
  logic [        NF-1:0]                 eligible;
  logic [        NF-1:0]                 candidates;
  logic [        NF-1:0]                 func_gnt;
  logic [FUNC_IDX_W-1:0]                 func_idx;
  logic [        NF-1:0][TX_SOURCES-1:0] source_gnt;
  logic [        NF-1:0]                 unused_source_valid;
  logic [        NF-1:0][ SRC_IDX_W-1:0] unused_source_idx;

  logic [        NF-1:0][ DEFICIT_W-1:0] deficit_next;
  logic                                  replenish_q;
  logic                                  charge_q;
  logic [    FUNC_W-1:0]                 charge_func_q;
  logic [   BYTES_W-1:0]                 charge_bytes_q;

  // ==========================================================================
  // Function pick
  // ==========================================================================

  // Functions whose deficit is not negative go first. When none of them has
  // work, the others are served anyway so the link never idles, and every
  // deficit is replenished.
  always_comb begin
    for (int f = 0; f < NF; f++) begin
      busy[f]      = |rdy[f];
      in_credit[f] = !deficit[f][DEFICIT_W-1];
    end
  end

  assign eligible   = busy & in_credit;
  assign candidates = (|eligible) ? eligible : busy;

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replenish_q    <= 1'b0;
      charge_q       <= 1'b0;
      charge_func_q  <= '0;
      charge_bytes_q <= '0;
    end else begin
      replenish_q    <= (|busy) && !(|eligible) && !replenish_q;
      charge_q       <= charge_valid;
      charge_func_q  <= charge_func;
      charge_bytes_q <= charge_bytes;
    end
  end

  // A replenish tops up an idle function only to its weight, so an idle
  // function never saves up more than one round.
  always_comb begin
    for (int f = 0; f < NF; f++) begin
      deficit_next[f] = deficit[f];
      if (replenish_q) begin
        deficit_next[f] = in_credit[f] ? DEFICIT_W'(weight[f]) : deficit[f] + DEFICIT_W'(weight[f]);
      end
      if (charge_q && charge_func_q == FUNC_W'(f)) begin
        deficit_next[f] = deficit_next[f] - DEFICIT_W'(charge_bytes_q);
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
