// ============================================================================
// ebl_walker_entry.sv : walk requests, prefetch launches and free slots
// ============================================================================

module ebl_walker_entry
  import ebl_pkg::*;
#(
    parameter int NF         = 33,
    parameter int SLOTS      = WALKS + PREFETCH_SLOTS,
    parameter int DEMANDS    = WALKS,
    parameter int SLOT_IDX_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    ebl_walk_if.walker walk,

    input logic [NF-1:0] quiesce,

    // busy slots
    input logic [SLOTS-1:0]             slot_busy,
    input logic [SLOTS-1:0][FUNC_W-1:0] slot_func,

    // demand slot allocation
    output logic                  accept,
    output logic [SLOT_IDX_W-1:0] demand_index,
    output logic [   FUNC_W-1:0] entry_func,
    output logic [  PASID_W-1:0] entry_pasid,
    output logic [    VPN_W-1:0] entry_vpn,

    // prefetch slot allocation
    input  logic                  launch_func_reset,
    output logic                  launch_ready,
    output logic [SLOT_IDX_W-1:0] prefetch_index,

    // busy functions
    output logic [NF-1:0] func_active
);

  logic             entry_valid_q;
  logic [SLOTS-1:0] demand_free;
  logic [SLOTS-1:0] prefetch_free;
  logic             demand_found;
  logic             prefetch_found;
  logic             entry_reset;

  always_comb begin
    entry_reset = 1'b0;
    for (int f = 0; f < NF; f++) begin
      if (entry_func == FUNC_W'(f)) begin
        entry_reset = quiesce[f];
      end
    end
  end

  // ==========================================================================
  // Free slots
  // ==========================================================================

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      demand_free[s]   = s < DEMANDS && !slot_busy[s];
      prefetch_free[s] = s >= DEMANDS && !slot_busy[s];
    end
  end

  ebl_ffs2 #(
      .N(SLOTS)
  ) u_demand_ffs (
      .vec  (demand_free),
      .found(demand_found),
      .idx  (demand_index)
  );

  ebl_ffs2 #(
      .N(SLOTS)
  ) u_prefetch_ffs (
      .vec  (prefetch_free),
      .found(prefetch_found),
      .idx  (prefetch_index)
  );

  assign launch_ready = prefetch_found && !launch_func_reset;

  // ==========================================================================
  // Walk requests
  // ==========================================================================

  // A walk request is registered before it takes a slot, because the TLB
  // forms it late in its cycle. A walk of a function in reset is dropped.
  assign walk.req_ready = !entry_valid_q || demand_found;
  assign accept = entry_valid_q && demand_found && !entry_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
    end else if (walk.req_valid && walk.req_ready) begin
      entry_valid_q <= 1'b1;
    end else if (accept || entry_reset) begin
      entry_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk.req_valid && walk.req_ready) begin
      entry_func  <= walk.req_func;
      entry_pasid <= walk.req_pasid;
      entry_vpn   <= walk.req_vpn;
    end
  end

  // Walks per function
  always_comb begin
    walk.func_busy = '0;
    func_active    = '0;
    for (int f = 0; f < NF; f++) begin
      int count;
      count = (entry_valid_q && entry_func == FUNC_W'(f)) ? 1 : 0;
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_busy[s] && slot_func[s] == FUNC_W'(f)) begin
          func_active[f] = 1'b1;
          if (s < DEMANDS) begin
            count++;
          end
        end
      end
      walk.func_busy[f] = count >= WALK_CAP;
    end
  end

endmodule
