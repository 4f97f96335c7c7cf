// ============================================================================
// ebl_rr_arb.sv : round-robin arbiter with registered pointer
// ============================================================================

module ebl_rr_arb #(
    parameter int N     = 4,
    parameter int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             advance,
    output logic [    N-1:0] gnt,
    output logic             gnt_valid,
    output logic [IDX_W-1:0] gnt_idx
);

  logic [    N-1:0] mask;
  logic [    N-1:0] masked_req;
  logic             masked_found;
  logic [IDX_W-1:0] masked_idx;
  logic             plain_found;
  logic [IDX_W-1:0] plain_idx;

  // Requests at or above pointer
  assign masked_req = req & mask;

  ebl_ffs2 #(
      .N(N)
  ) u_masked_ffs (
      .vec  (masked_req),
      .found(masked_found),
      .idx  (masked_idx)
  );

  ebl_ffs2 #(
      .N(N)
  ) u_plain_ffs (
      .vec  (req),
      .found(plain_found),
      .idx  (plain_idx)
  );

  assign gnt_valid = plain_found;
  assign gnt_idx   = masked_found ? masked_idx : plain_idx;

  always_comb begin
    gnt = '0;
    if (gnt_valid) begin
      gnt[gnt_idx] = 1'b1;
    end
  end

  // Thermometer mask past grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (advance && gnt_valid) begin
      for (int i = 0; i < N; i++) begin
        mask[i] <= (i > int'(gnt_idx));
      end
      if (int'(gnt_idx) == N - 1) begin
        mask <= '1;
      end
    end
  end

endmodule
