// ============================================================================
// ebl_walker_answer.sv : walk answers and neighbour installs to the TLB
// ============================================================================

module ebl_walker_answer
  import ebl_pkg::*;
#(
    parameter int SLOTS      = WALKS + PREFETCH_SLOTS,
    parameter int SLOT_IDX_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // finished demand walks
    input  logic           [SLOTS-1:0]              want,
    input  logic           [SLOTS-1:0]              kill,
    input  logic           [SLOTS-1:0][ FUNC_W-1:0] slot_func,
    input  logic           [SLOTS-1:0][PASID_W-1:0] slot_pasid,
    input  logic           [SLOTS-1:0][  VPN_W-1:0] slot_vpn,
    input  ebl_fault_e     [SLOTS-1:0]              slot_fault,
    input  ebl_page_size_e [SLOTS-1:0]              slot_size,
    input  logic           [SLOTS-1:0][  PFN_W-1:0] slot_pfn,
    input  logic           [SLOTS-1:0]              slot_read,
    input  logic           [SLOTS-1:0]              slot_write,
    input  logic           [SLOTS-1:0]              slot_ns,
    output logic           [SLOTS-1:0]              taken,

    // Neighbour installs
    input  logic                         neighbour_valid,
    output logic                         neighbour_ready,
    input  logic           [ FUNC_W-1:0] neighbour_func,
    input  logic           [PASID_W-1:0] neighbour_pasid,
    input  logic           [  VPN_W-1:0] neighbour_vpn,
    input  ebl_page_size_e               neighbour_size,
    input  logic           [  PFN_W-1:0] neighbour_pfn,
    input  logic                         neighbour_read,
    input  logic                         neighbour_write,
    input  logic                         neighbour_ns,

    ebl_walk_if.walker walk
);

  logic [     SLOTS-1:0] gnt;
  logic                  pick;
  logic [SLOT_IDX_W-1:0] index;
  logic                  pick_kill;

  ebl_rr_arb #(
      .N(SLOTS)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (want),
      .advance  (pick),
      .gnt      (gnt),
      .gnt_valid(pick),
      .gnt_idx  (index)
  );

  assign taken    = pick ? gnt : '0;
  assign neighbour_ready = !pick;

  always_comb begin
    pick_kill = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (index == SLOT_IDX_W'(s)) begin
        pick_kill = kill[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk.rsp_valid <= 1'b0;
    end else begin
      walk.rsp_valid <= (pick && !pick_kill) || (!pick && neighbour_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      walk.rsp_neighbour <= 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (index == SLOT_IDX_W'(s)) begin
          walk.rsp_func  <= slot_func[s];
          walk.rsp_pasid <= slot_pasid[s];
          walk.rsp_vpn   <= slot_vpn[s];
          walk.rsp_fault <= slot_fault[s];
          walk.rsp_size  <= slot_size[s];
          walk.rsp_pfn   <= slot_pfn[s];
          walk.rsp_read  <= slot_read[s];
          walk.rsp_write <= slot_write[s];
          walk.rsp_ns    <= slot_ns[s];
        end
      end
    end else if (neighbour_valid) begin
      walk.rsp_neighbour <= 1'b1;
      walk.rsp_func      <= neighbour_func;
      walk.rsp_pasid     <= neighbour_pasid;
      walk.rsp_vpn       <= neighbour_vpn;
      walk.rsp_fault     <= FLT_NONE;
      walk.rsp_size      <= neighbour_size;
      walk.rsp_pfn       <= neighbour_pfn;
      walk.rsp_read      <= neighbour_read;
      walk.rsp_write     <= neighbour_write;
      walk.rsp_ns        <= neighbour_ns;
    end
  end

endmodule
