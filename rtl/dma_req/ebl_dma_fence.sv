// ============================================================================
// ebl_dma_fence.sv : translated requests in flight per epoch
// ============================================================================

module ebl_dma_fence
  import ebl_pkg::*;
  import ebl_dma_pkg::*;
#(
    parameter int NF    = 33,
    parameter int DEC_N = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [NF-1:0] epoch,

    // Translations taken
    input logic [XLATE_LANES-1:0]             inc_valid,
    input logic [XLATE_LANES-1:0][FUNC_W-1:0] inc_func,
    input logic [XLATE_LANES-1:0]             inc_epoch,

    // Read counts to tags
    input logic                    add_valid,
    input logic [BURST_TAGS_W-1:0] add_count,
    input logic [      FUNC_W-1:0] add_func,
    input logic                    add_epoch,

    // last requests and releases
    input logic [DEC_N-1:0]             dec_valid,
    input logic [DEC_N-1:0][FUNC_W-1:0] dec_func,
    input logic [DEC_N-1:0]             dec_epoch,

    // Lookups in the TLB
    input logic [LOOK_STAGES-1:0]             look_valid,
    input logic [LOOK_STAGES-1:0][FUNC_W-1:0] look_func,

    output logic [NF-1:0] noncur_idle
);

  localparam int CNT_W  = 11;
  localparam int EPOCHS = 2;

  logic [NF-1:0][EPOCHS-1:0][CNT_W-1:0] count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      for (int f = 0; f < NF; f++) begin
        for (int e = 0; e < EPOCHS; e++) begin
          logic [CNT_W-1:0] next;
          next = count[f][e];
          for (int k = 0; k < 2; k++) begin
            if (inc_valid[k] && inc_func[k] == FUNC_W'(f) && inc_epoch[k] == 1'(e)) begin
              next = next + 1'b1;
            end
          end
          if (add_valid && add_func == FUNC_W'(f) && add_epoch == 1'(e)) begin
            next = next + CNT_W'(add_count);
          end
          for (int k = 0; k < DEC_N; k++) begin
            if (dec_valid[k] && dec_func[k] == FUNC_W'(f) && dec_epoch[k] == 1'(e)) begin
              next = next - 1'b1;
            end
          end
          count[f][e] <= next;
        end
      end
    end
  end

  // A lookup between request and result is in neither count yet, so its
  // function is held busy for both epochs.
  always_comb begin
    for (int f = 0; f < NF; f++) begin
      logic looking;
      looking = 1'b0;
      for (int s = 0; s < 3; s++) begin
        looking = looking || (look_valid[s] && look_func[s] == FUNC_W'(f));
      end
      noncur_idle[f] = (count[f][!epoch[f]] == '0) && !looking;
    end
  end

endmodule
