// ============================================================================
// ebl_walker_regs.sv : PASID table base and size per function
// ============================================================================

module ebl_walker_regs
  import ebl_pkg::*;
  import ebl_walker_pkg::*;
#(
    parameter int NF = 33
) (
    input logic clk,
    input logic rst_n,

    ebl_reg_if.dev regs,

    // Function reset
    input logic              clear_valid,
    input logic [FUNC_W-1:0] clear_func,

    // PASID table base and size
    output logic [NF-1:0][PA_W-PAGE_SHIFT-1:0] pasid_base,
    output logic [NF-1:0][     PASID_SIZE_W-1:0] pasid_size
);

  localparam int BASE_W = PA_W - PAGE_SHIFT;
  localparam int LO_W   = 32 - PAGE_SHIFT;

  logic [NF-1:0][BASE_W-1:0] base_q;
  logic [NF-1:0][PASID_SIZE_W-1:0] size_q;
  logic                      rsp_valid_q;
  logic [  DW_W-1:0]             rsp_rdata_q;
  logic                      rsp_err_q;
  logic [  DW_W-1:0]             read_value;
  logic                      known;
  logic [  DW_W-1:0]             lo_value;
  logic [  DW_W-1:0]             hi_value;
  logic [  DW_W-1:0]             size_value;
  logic [  DW_W-1:0]             write_mask;

  assign pasid_base = base_q;
  assign pasid_size = size_q;

  // ==========================================================================
  // Decode
  // ==========================================================================

  always_comb begin
    lo_value   = '0;
    hi_value   = '0;
    size_value = '0;
    for (int f = 0; f < NF; f++) begin
      if (regs.req_func == FUNC_W'(f)) begin
        lo_value   = {base_q[f][LO_W-1:0], {PAGE_SHIFT{1'b0}}};
        hi_value   = base_q[f][BASE_W-1:LO_W];
        size_value = DW_W'(size_q[f]);
      end
    end
    for (int b = 0; b < 4; b++) begin
      write_mask[8*b+:8] = {8{regs.req_be[b]}};
    end
  end

  always_comb begin
    known      = 1'b1;
    read_value = '0;
    case (regs.req_addr)
      REG_PASID_BASE_LO: read_value = lo_value;
      REG_PASID_BASE_HI: read_value = hi_value;
      REG_PASID_SIZE:    read_value = size_value;
      default:           known = 1'b0;
    endcase
  end

  // ==========================================================================
  // Access, answered in the next cycle
  // ==========================================================================

  assign regs.req_ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q <= '0;
      size_q <= '0;
    end else begin
      for (int f = 0; f < NF; f++) begin
        if (clear_valid && clear_func == FUNC_W'(f)) begin
          base_q[f] <= '0;
          size_q[f] <= '0;
        end else if (regs.req_valid && regs.req_write && regs.req_func == FUNC_W'(f)) begin
          case (regs.req_addr)
            REG_PASID_BASE_LO: begin
              base_q[f][LO_W-1:0] <= LO_W'(((lo_value & ~write_mask)
                                            | (regs.req_wdata & write_mask)) >> PAGE_SHIFT);
            end
            REG_PASID_BASE_HI: begin
              base_q[f][BASE_W-1:LO_W] <= (hi_value & ~write_mask) | (regs.req_wdata & write_mask);
            end
            REG_PASID_SIZE: begin
              size_q[f] <= 5'((size_value & ~write_mask) | (regs.req_wdata & write_mask));
            end
            default: ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_valid_q <= regs.req_valid;
      if (regs.req_valid) begin
        rsp_err_q   <= !known;
        rsp_rdata_q <= regs.req_write ? '0 : read_value;
      end
    end
  end

  assign regs.rsp_valid = rsp_valid_q;
  assign regs.rsp_rdata = rsp_rdata_q;
  assign regs.rsp_err   = rsp_err_q;

endmodule
