// ============================================================================
// ebl_walker_prefetch.sv : sequential leaf line stream detection
// ============================================================================

module ebl_walker_prefetch
  import ebl_pkg::*;
#(
    parameter int NF      = 33,
    parameter int STREAMS = 4
) (
    input logic clk,
    input logic rst_n,

    // demand line uses
    input logic               use_valid,
    input logic [ FUNC_W-1:0] use_func,
    input logic [PASID_W-1:0] use_pasid,
    input logic [  VPN_W-4:0] use_line_number,

    // prefetch launch
    output logic               launch_valid,
    input  logic               launch_ready,
    output logic [ FUNC_W-1:0] launch_func,
    output logic [PASID_W-1:0] launch_pasid,
    output logic [  VPN_W-1:0] launch_vpn,

          ebl_inv_if.dst          inv,
    input logic          [NF-1:0] quiesce
);

  localparam int LINE_W = VPN_W - 3;
  localparam int IDX_W  = (STREAMS > 1) ? $clog2(STREAMS) : 1;

  // Prefetch streams
  logic [STREAMS-1:0]              valid_q;
  logic [STREAMS-1:0]              active_q;
  logic [STREAMS-1:0][ FUNC_W-1:0] func_q;
  logic [STREAMS-1:0][PASID_W-1:0] pasid_q;
  logic [STREAMS-1:0][ LINE_W-1:0] last_q;
  logic [STREAMS-1:0][ LINE_W-1:0] next_q;
  logic [STREAMS-1:0][ LINE_W-1:0] limit_q;

  // The use is registered because it is formed from the buffer lookup.
  logic                            use_valid_q;
  logic [ FUNC_W-1:0]              use_func_q;
  logic [PASID_W-1:0]              use_pasid_q;
  logic [ LINE_W-1:0]              use_line;
  logic [STREAMS-1:0]              owner;
  logic [STREAMS-1:0]              stop;
  logic [STREAMS-1:0]              want;
  logic                            owner_found;
  logic [  IDX_W-1:0]              owner_index;
  logic [  IDX_W-1:0]              replace_q;
  logic [  IDX_W-1:0]              use_index;
  logic [STREAMS-1:0]              launch_gnt;
  logic [  IDX_W-1:0]              launch_index;
  logic                            launch_take;

  function automatic logic func_bit(input logic [NF-1:0] vec, input logic [FUNC_W-1:0] index);
    logic bit_value;
    bit_value = 1'b0;
    for (int f = 0; f < NF; f++) begin
      if (index == FUNC_W'(f)) begin
        bit_value = vec[f];
      end
    end
    return bit_value;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      use_valid_q <= 1'b0;
    end else begin
      use_valid_q <= use_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (use_valid) begin
      use_func_q  <= use_func;
      use_pasid_q <= use_pasid;
      use_line    <= use_line_number;
    end
  end

  // ==========================================================================
  // Streams
  // ==========================================================================

  // Invalidation or reset stops streams
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      owner[s] = valid_q[s] && func_q[s] == use_func_q && pasid_q[s] == use_pasid_q;
      stop[s] = (inv.valid && func_q[s] == inv.func) || func_bit(quiesce, func_q[s]);
      want[s] = valid_q[s] && active_q[s] && !stop[s]
          && (limit_q[s] - next_q[s]) < LINE_W'(PREFETCH_AHEAD);
    end
  end

  ebl_ffs2 #(
      .N(STREAMS)
  ) u_owner_ffs (
      .vec  (owner),
      .found(owner_found),
      .idx  (owner_index)
  );

  assign use_index = owner_found ? owner_index : replace_q;

  ebl_rr_arb #(
      .N(STREAMS)
  ) u_launch_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (want),
      .advance  (launch_take),
      .gnt      (launch_gnt),
      .gnt_valid(launch_valid),
      .gnt_idx  (launch_index)
  );

  assign launch_take  = launch_valid && launch_ready;
  assign launch_func  = func_q[launch_index];
  assign launch_pasid = pasid_q[launch_index];
  assign launch_vpn   = {next_q[launch_index], 3'b000};

  // Two demanded lines in a row open a window of PREFETCH_AHEAD lines past
  // the demanded one, and next never falls behind the demand.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      active_q  <= '0;
      replace_q <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (launch_gnt[s] && launch_take) begin
          next_q[s] <= next_q[s] + 1'b1;
        end
        if (stop[s]) begin
          active_q[s] <= 1'b0;
        end
      end
      if (use_valid_q && !func_bit(quiesce, use_func_q)) begin
        if (!owner_found) begin
          replace_q <= replace_q + 1'b1;
        end
        valid_q[use_index] <= 1'b1;
        func_q[use_index]  <= use_func_q;
        pasid_q[use_index] <= use_pasid_q;
        last_q[use_index]  <= use_line;
        if (owner_found && use_line == last_q[use_index] + 1'b1) begin
          active_q[use_index] <= !stop[use_index];
          limit_q[use_index]  <= use_line + LINE_W'(PREFETCH_AHEAD);
          if (!active_q[use_index] || (next_q[use_index] - use_line) > LINE_W'(PREFETCH_AHEAD)) begin
            next_q[use_index] <= use_line + 1'b1;
          end
        end else if (!(owner_found && use_line == last_q[use_index])) begin
          active_q[use_index] <= 1'b0;
          next_q[use_index]   <= use_line + 1'b1;
          limit_q[use_index]  <= use_line;
        end
      end
    end
  end

endmodule
