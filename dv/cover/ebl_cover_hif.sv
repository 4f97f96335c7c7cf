// ============================================================================
// ebl_cover_hif.sv : cover points at the block ports
// ============================================================================

module ebl_cover_hif
  import ebl_pkg::*;
#(
    parameter int NF = 33
) (
    input logic clk,
    input logic rst_n,

    input logic            rx_valid,
    input logic            rx_ready,
    input logic [SEGS-1:0] rx_sop,
    input logic [SEGS-1:0] rx_eop,
    input logic            tx_valid,
    input logic            tx_ready,
    input logic [SEGS-1:0] tx_sop,
    input logic [SEGS-1:0] tx_eop,

    input logic          link_up,
    input logic [NF-1:0] flr_req,

    input logic       fault_valid,
    input logic       fault_ready,
    input logic [3:0] fault_code
);

  localparam int TRAFFIC_WINDOW = 64;

  // ==========================================================================
  // Two TLPs a beat
  // ==========================================================================

  // {sop, eop} of a beat that starts or ends two TLPs
  localparam logic [3:0] BOTH_WHOLE  = 4'b11_11;
  localparam logic [3:0] END_START   = 4'b10_01;
  localparam logic [3:0] END_WHOLE   = 4'b10_11;
  localparam logic [3:0] WHOLE_START = 4'b11_01;

  covergroup cg_two_tlps with function sample (logic side, logic [3:0] shape);
    side_cp : coverpoint side {
      bins rx = {1'b0};
      bins tx = {1'b1};
    }
    shape_cp : coverpoint shape {
      bins both_whole  = {BOTH_WHOLE};
      bins end_start   = {END_START};
      bins end_whole   = {END_WHOLE};
      bins whole_start = {WHOLE_START};
    }
    side_x_shape : cross side_cp, shape_cp;
  endgroup

  cg_two_tlps two_tlps = new();

  always @(posedge clk) begin
    if (rst_n && rx_valid && rx_ready) begin
      two_tlps.sample(1'b0, {rx_sop, rx_eop});
    end
    if (rst_n && tx_valid && tx_ready) begin
      two_tlps.sample(1'b1, {tx_sop, tx_eop});
    end
  end

  // ==========================================================================
  // Fault codes
  // ==========================================================================

  covergroup cg_fault with function sample (logic [3:0] code);
    code_cp : coverpoint code {
      bins pasid_range = {FLT_PASID_RANGE};
      bins pasid_inv   = {FLT_PASID_INV};
      bins pasid_rsvd  = {FLT_PASID_RSVD};
      bins pte_inv     = {FLT_PTE_INV};
      bins pte_rsvd    = {FLT_PTE_RSVD};
      bins level       = {FLT_LEVEL};
      bins perm_r      = {FLT_PERM_R};
      bins perm_w      = {FLT_PERM_W};
      bins read_err    = {FLT_READ_ERR};
      bins bme         = {FLT_BME};
    }
  endgroup

  cg_fault fault = new();

  always @(posedge clk) begin
    if (rst_n && fault_valid && fault_ready) begin
      fault.sample(fault_code);
    end
  end

  // ==========================================================================
  // Resets in mid-traffic
  // ==========================================================================

  // The window counter is never reset, so that it still tells after rst_n
  // falls whether TLPs were moving.
  int unsigned since_traffic = TRAFFIC_WINDOW;
  logic        rst_seen = 1'b0;
  logic        link_seen = 1'b0;
  logic [NF-1:0] flr_seen = '0;

  typedef enum logic [1:0] {
    RESET_FLR_PF,
    RESET_FLR_VF,
    RESET_LINK_DOWN,
    RESET_BLOCK
  } reset_kind_e;

  covergroup cg_reset with function sample (reset_kind_e kind);
    kind_cp : coverpoint kind {
      bins flr_pf    = {RESET_FLR_PF};
      bins flr_vf    = {RESET_FLR_VF};
      bins link_down = {RESET_LINK_DOWN};
      bins block     = {RESET_BLOCK};
    }
  endgroup

  cg_reset reset_kind = new();

  always @(posedge clk) begin
    logic busy;
    busy = since_traffic < TRAFFIC_WINDOW;
    if (busy && rst_seen && !rst_n) begin
      reset_kind.sample(RESET_BLOCK);
    end
    if (busy && rst_n && link_seen && !link_up) begin
      reset_kind.sample(RESET_LINK_DOWN);
    end
    if (busy && rst_n && flr_req[0] && !flr_seen[0]) begin
      reset_kind.sample(RESET_FLR_PF);
    end
    if (busy && rst_n && ((flr_req & ~flr_seen) >> 1) != '0) begin
      reset_kind.sample(RESET_FLR_VF);
    end
    rst_seen  <= rst_n;
    link_seen <= link_up;
    flr_seen  <= flr_req;
    if ((rx_valid && rx_ready) || (tx_valid && tx_ready)) begin
      since_traffic <= 0;
    end else if (since_traffic < TRAFFIC_WINDOW) begin
      since_traffic <= since_traffic + 1;
    end
  end

endmodule

bind ebl_hif ebl_cover_hif #(
    .NF(NF)
) u_cover_hif (
    .clk        (clk),
    .rst_n      (rst_n),
    .rx_valid   (rx_valid),
    .rx_ready   (rx_ready),
    .rx_sop     (rx_sop),
    .rx_eop     (rx_eop),
    .tx_valid   (tx_valid),
    .tx_ready   (tx_ready),
    .tx_sop     (tx_sop),
    .tx_eop     (tx_eop),
    .link_up    (link_up),
    .flr_req    (flr_req),
    .fault_valid(fault.valid),
    .fault_ready(fault.ready),
    .fault_code (fault.code)
);
