// ============================================================================
// ebl_cpl_buf_align.sv : payload realignment to 64-byte blocks
// ============================================================================

module ebl_cpl_buf_align
  import ebl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Completion lanes
    input logic [SEGS-1:0]              lane_accept,
    input logic [SEGS-1:0]              lane_first,
    input logic [SEGS-1:0][DWIDX_W-1:0] lane_shift,
    input logic [SEGS-1:0][  SEG_W-1:0] lane_data,

    // Blocks at tag update time
    output logic [SEGS-1:0][SEG_W-1:0] d_main,
    output logic [SEGS-1:0][SEG_W-1:0] d_extra
);


  // ==========================================================================
  // Input stage
  // ==========================================================================

  logic [SEGS-1:0]              a_valid;
  logic [SEGS-1:0]              a_first;
  logic [SEGS-1:0][DWIDX_W-1:0] a_shift;
  logic [SEGS-1:0][  SEG_W-1:0] a_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= '0;
    end else begin
      a_valid <= lane_accept;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < SEGS; l++) begin
      if (lane_accept[l]) begin
        a_first[l] <= lane_first[l];
        a_shift[l] <= lane_shift[l];
        a_data[l]  <= lane_data[l];
      end
    end
  end

  // ==========================================================================
  // Rotate by the DW offset of the lower address
  // ==========================================================================

  logic [SEGS-1:0][SEG_W-1:0] a_rotated;

  // The upper half of the doubled segment is the segment rotated up.
  always_comb begin
    for (int l = 0; l < SEGS; l++) begin
      logic [2*SEG_W-1:0] doubled;

      doubled      = {a_data[l], a_data[l]} << (a_shift[l] * DW_W);
      a_rotated[l] = SEG_W'(doubled >> SEG_W);
    end
  end

  logic [SEGS-1:0]              b_valid;
  logic [SEGS-1:0]              b_first;
  logic [SEGS-1:0][DWIDX_W-1:0] b_shift;
  logic [SEGS-1:0][  SEG_W-1:0] b_rotated;
  logic [SEGS-1:0]              c_valid;
  logic [SEGS-1:0]              c_first;
  logic [SEGS-1:0][DWIDX_W-1:0] c_shift;
  logic [SEGS-1:0][  SEG_W-1:0] c_rotated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= '0;
      c_valid <= '0;
    end else begin
      b_valid <= a_valid;
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < SEGS; l++) begin
      if (a_valid[l]) begin
        b_first[l]   <= a_first[l];
        b_shift[l]   <= a_shift[l];
        b_rotated[l] <= a_rotated[l];
      end
      if (b_valid[l]) begin
        c_first[l]   <= b_first[l];
        c_shift[l]   <= b_shift[l];
        c_rotated[l] <= b_rotated[l];
      end
    end
  end

  // ==========================================================================
  // Merge with the tail of the previous piece
  // ==========================================================================

  // The previous piece of lane 0 is lane 1 of the last beat that carried one,
  // so its rotated data is held here across idle beats.
  logic [SEG_W-1:0]            held_tail;
  logic [ SEGS-1:0][SEG_W-1:0] previous;
  logic [ SEGS-1:0][SEG_W-1:0] main_block;

  always_ff @(posedge clk) begin
    if (c_valid[1]) begin
      held_tail <= c_rotated[1];
    end
  end

  always_comb begin
    previous[0] = held_tail;
    previous[1] = c_rotated[0];
    for (int l = 0; l < SEGS; l++) begin
      for (int d = 0; d < SEG_DW; d++) begin
        if (d >= int'(c_shift[l]) || c_first[l]) begin
          main_block[l][d*DW_W+:DW_W] = c_rotated[l][d*DW_W+:DW_W];
        end else begin
          main_block[l][d*DW_W+:DW_W] = previous[l][d*DW_W+:DW_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < SEGS; l++) begin
      if (c_valid[l]) begin
        d_main[l]  <= main_block[l];
        d_extra[l] <= c_rotated[l];
      end
    end
  end

endmodule
