// ============================================================================
// ebl_fence_formal.sv : proof harness of the epoch counts
// ============================================================================

module ebl_fence_formal
  import ebl_pkg::*;
#(
    parameter int NF    = 2,
    parameter int DEC_N = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [NF-1:0] epoch,

    input logic [1:0]             inc_valid,
    input logic [1:0][FUNC_W-1:0] inc_func,
    input logic [1:0]             inc_epoch,

    input logic              add_valid,
    input logic [       5:0] add_count,
    input logic [FUNC_W-1:0] add_func,
    input logic              add_epoch,

    input logic [DEC_N-1:0]             dec_valid,
    input logic [DEC_N-1:0][FUNC_W-1:0] dec_func,
    input logic [DEC_N-1:0]             dec_epoch,

    input logic [2:0]             look_valid,
    input logic [2:0][FUNC_W-1:0] look_func,

    // the witness is taken from lane 0 of the counted translations
    input logic pick,
    input logic finish
);

  logic [NF-1:0] noncur_idle;

  ebl_dma_fence #(
      .NF   (NF),
      .DEC_N(DEC_N)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .epoch      (epoch),
      .inc_valid  (inc_valid),
      .inc_func   (inc_func),
      .inc_epoch  (inc_epoch),
      .add_valid  (add_valid),
      .add_count  (add_count),
      .add_func   (add_func),
      .add_epoch  (add_epoch),
      .dec_valid  (dec_valid),
      .dec_func   (dec_func),
      .dec_epoch  (dec_epoch),
      .look_valid (look_valid),
      .look_func  (look_func),
      .noncur_idle(noncur_idle)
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
  // Witness request
  // ==========================================================================

  localparam int CNT_W = 11;
  localparam int IN_FLIGHT_MAX = 1000;

  logic              w_live;
  logic [FUNC_W-1:0] w_func;
  logic              w_epoch;
  logic              w_take;
  logic              w_end;
  logic [NF-1:0][1:0][CNT_W-1:0] adds;
  logic [NF-1:0][1:0][CNT_W-1:0] decs;
  logic [NF-1:0][1:0][CNT_W-1:0] held;

  assign w_take = pick && !w_live && inc_valid[0];

  always_comb begin
    adds = '0;
    decs = '0;
    held = '0;
    w_end = 1'b0;
    for (int f = 0; f < NF; f++) begin
      for (int e = 0; e < 2; e++) begin
        for (int k = 0; k < 2; k++) begin
          if (inc_valid[k] && inc_func[k] == FUNC_W'(f) && inc_epoch[k] == 1'(e)) begin
            adds[f][e] = adds[f][e] + 1'b1;
          end
        end
        if (add_valid && add_func == FUNC_W'(f) && add_epoch == 1'(e)) begin
          adds[f][e] = adds[f][e] + CNT_W'(add_count);
        end
        for (int k = 0; k < DEC_N; k++) begin
          if (dec_valid[k] && dec_func[k] == FUNC_W'(f) && dec_epoch[k] == 1'(e)) begin
            decs[f][e] = decs[f][e] + 1'b1;
          end
        end
        if (w_live && w_func == FUNC_W'(f) && w_epoch == 1'(e)) begin
          held[f][e] = CNT_W'(1);
          w_end = finish && decs[f][e] != '0;
        end
      end
    end
  end

  // Contract of the requester: every function is below NF, a request is
  // released once, under the epoch it was counted with, so the releases of
  // a cycle never exceed the requests in flight, and the requests in flight
  // stay below the descriptor pool. The witness is held back from release
  // until it finishes.
  always_comb begin
    if (rst_n && started) begin
      for (int k = 0; k < 2; k++) begin
        assume (!inc_valid[k] || int'(inc_func[k]) < NF);
      end
      assume (!add_valid || int'(add_func) < NF);
      for (int k = 0; k < DEC_N; k++) begin
        assume (!dec_valid[k] || int'(dec_func[k]) < NF);
      end
      for (int f = 0; f < NF; f++) begin
        for (int e = 0; e < 2; e++) begin
          assume (decs[f][e] <= dut.count[f][e] - (w_end ? '0 : held[f][e]));
          assume (dut.count[f][e] < CNT_W'(IN_FLIGHT_MAX));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_live  <= 1'b0;
      w_func  <= '0;
      w_epoch <= 1'b0;
    end else if (w_take) begin
      w_live  <= 1'b1;
      w_func  <= inc_func[0];
      w_epoch <= inc_epoch[0];
    end else if (w_end) begin
      w_live <= 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic w_counted;
  logic w_exposed;

  always_comb begin
    w_counted = !w_live;
    w_exposed = 1'b0;
    for (int f = 0; f < NF; f++) begin
      if (w_live && w_func == FUNC_W'(f)) begin
        w_counted = dut.count[f][w_epoch] != '0;
        w_exposed = epoch[f] != w_epoch && noncur_idle[f];
      end
    end
  end

  // the witness is in its epoch's count until it is released
  witness_counted :
  assert property (@(posedge clk) !(rst_n && started) || w_counted);

  // A request counted under the epoch that is no longer current keeps its
  // function from looking idle, so no fence completes while it is in flight.
  noncur_held :
  assert property (@(posedge clk) !(rst_n && started && w_exposed));

  // reached: the witness in flight after its function's epoch moved on
  logic w_noncur;

  always_comb begin
    w_noncur = 1'b0;
    for (int f = 0; f < NF; f++) begin
      if (w_live && w_func == FUNC_W'(f) && epoch[f] != w_epoch) begin
        w_noncur = 1'b1;
      end
    end
  end

  noncur_reached :
  cover property (@(posedge clk) rst_n && started && w_noncur);

endmodule
