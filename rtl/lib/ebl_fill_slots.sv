// ============================================================================
// ebl_fill_slots.sv : install slot choice and valid bits of a cache
// ============================================================================

module ebl_fill_slots #(
    parameter int N     = 16,
    parameter int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         install,
    input  logic [N-1:0] same_key,
    input  logic [N-1:0] drop,
    output logic [N-1:0] valid,
    output logic [N-1:0] target
);

  logic             free_found;
  logic [IDX_W-1:0] free_index;
  logic [IDX_W-1:0] next_victim_q;

  ebl_ffs2 #(
      .N(N)
  ) u_free_ffs (
      .vec  (~valid),
      .found(free_found),
      .idx  (free_index)
  );

  // Same key, else lowest free slot, else rotating victim.
  always_comb begin
    target = '0;
    if (|same_key) begin
      target = same_key;
    end else if (free_found) begin
      target[free_index] = 1'b1;
    end else begin
      target[next_victim_q] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_victim_q <= '0;
    end else if (install && !(|same_key) && !free_found) begin
      next_victim_q <= (next_victim_q == IDX_W'(N - 1)) ? '0 : next_victim_q + 1'b1;
    end
  end

  // An install wins over a drop of the same slot.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (install && target[i]) begin
          valid[i] <= 1'b1;
        end else if (drop[i]) begin
          valid[i] <= 1'b0;
        end
      end
    end
  end

endmodule
