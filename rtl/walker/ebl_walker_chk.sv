// ============================================================================
// ebl_walker_chk.sv : table walker assertions
// ============================================================================

module ebl_walker_chk
  import ebl_pkg::*;
  import ebl_walker_pkg::*;
#(
    parameter int NF = 33
) (
    input logic clk,
    input logic rst_n,

    input logic [NF-1:0] quiesce,
    input logic [NF-1:0] bme,
    input logic [NF-1:0] flr_ack,
    input logic [NF-1:0] func_active,

    // walks
    input logic               walk_req_valid,
    input logic               walk_req_ready,
    input logic [ FUNC_W-1:0] walk_req_func,
    input logic [PASID_W-1:0] walk_req_pasid,
    input logic [  VPN_W-1:0] walk_req_vpn,
    input logic [     NF-1:0] func_busy,
    input logic               walk_rsp_valid,
    input logic [ FUNC_W-1:0] walk_rsp_func,
    input logic [PASID_W-1:0] walk_rsp_pasid,
    input logic [  VPN_W-1:0] walk_rsp_vpn,
    input logic               walk_rsp_neighbour,

    // neighbour installs and invalidations
    input logic               neighbour_valid,
    input logic               neighbour_ready,
    input logic [ FUNC_W-1:0] neighbour_func,
    input logic [ENTRY_W-1:0] neighbour_pte,
    input logic [     NF-1:0] neighbour_held,
    input logic               neighbour_lost,
    input logic               inv_valid,
    input logic [ FUNC_W-1:0] inv_func,

    // leaf-line buffer
    input logic [LEAF_LINES-1:0]             leaf_valid,
    input logic [LEAF_LINES-1:0][FUNC_W-1:0] leaf_func,
    input logic                              leaf_place_valid,
    input logic [LEAF_LINES-1:0]             leaf_place_target,

    // internal tags
    input logic              tag_req_valid,
    input logic [FUNC_W-1:0] tag_req_func,
    input logic              tag_req_prefetch,
    input logic [  PA_W-1:0] tag_req_addr,
    input logic              tag_gnt,
    input logic [ TAG_W-1:0] tag_gnt_tag,
    input logic              tag_drop_valid,
    input logic [ TAG_W-1:0] tag_drop_tag,
    input logic [    NF-1:0] tag_func_full,
    input logic [    NF-1:0] tag_func_pf_full,
    input logic              cpl_valid,
    input logic [ TAG_W-1:0] cpl_tag,

    // internal tags due
    input logic [int_pool(NF)-1:0] tag_due,

    // slots waiting for a tag, and parked walks
    input logic [WALKS+PREFETCH_SLOTS-1:0]             slot_busy,
    input logic [WALKS+PREFETCH_SLOTS-1:0]             slot_waiting,
    input logic [WALKS+PREFETCH_SLOTS-1:0]             slot_halted,
    input logic [WALKS+PREFETCH_SLOTS-1:0][FUNC_W-1:0] slot_func,
    input logic                                        park_push,
    input logic                                        park_room,

    // transmit source
    input logic [    NF-1:0] tx_rdy,
    input logic              tx_gnt,
    input logic [FUNC_W-1:0] tx_gnt_func,
    input logic              tx_req_valid,
    input logic [ LEN_W-1:0] tx_req_len,
    input logic [       5:0] tx_req_offset
);

  // The walker holds a request in its input register beside its slots and
  // its parked walks, and a slot is free again in the cycle its answer is in
  // the output register.
  localparam int OPEN  = 2 * WALKS + 2;
  localparam int CNT_W = $clog2(OPEN + 1);

  // Failure count, read by the unit testbench
  int                            own_failures = 0;
  /* verilator lint_off UNUSEDSIGNAL */
  int                            failures;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [ OPEN-1:0]              open_valid_q;
  logic [ OPEN-1:0][ FUNC_W-1:0] open_func_q;
  logic [ OPEN-1:0][PASID_W-1:0] open_pasid_q;
  logic [ OPEN-1:0][  VPN_W-1:0] open_vpn_q;
  logic                          answer_known;
  logic                          open_room;
  logic [CNT_W-1:0]              open_count   [NF];

  assign failures = own_failures + u_tag_hold.failures;

  function automatic void failed(string name);
    own_failures++;
    $error("%m: %s", name);
  endfunction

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

  // ==========================================================================
  // Every walk is answered once, unless its function is reset
  // ==========================================================================

  always_comb begin
    answer_known = 1'b0;
    open_room    = 1'b0;
    for (int i = 0; i < OPEN; i++) begin
      if (open_valid_q[i] && open_func_q[i] == walk_rsp_func && open_pasid_q[i] == walk_rsp_pasid
          && open_vpn_q[i] == walk_rsp_vpn) begin
        answer_known = 1'b1;
      end
      if (!open_valid_q[i]) begin
        open_room = 1'b1;
      end
    end
    for (int f = 0; f < NF; f++) begin
      open_count[f] = '0;
      for (int i = 0; i < OPEN; i++) begin
        if (open_valid_q[i] && open_func_q[i] == FUNC_W'(f)) begin
          open_count[f] = open_count[f] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid_q <= '0;
    end else begin
      logic taken;
      logic removed;
      taken   = 1'b0;
      removed = 1'b0;
      for (int i = 0; i < OPEN; i++) begin
        if (open_valid_q[i] && func_bit(quiesce, open_func_q[i])) begin
          open_valid_q[i] <= 1'b0;
        end else if (!removed && walk_rsp_valid && !walk_rsp_neighbour && open_valid_q[i]
                     && open_func_q[i] == walk_rsp_func && open_pasid_q[i] == walk_rsp_pasid
                     && open_vpn_q[i] == walk_rsp_vpn) begin
          open_valid_q[i] <= 1'b0;
          removed = 1'b1;
        end else if (!taken && !open_valid_q[i] && walk_req_valid && walk_req_ready
                     && !func_bit(quiesce, walk_req_func)) begin
          open_valid_q[i] <= 1'b1;
          open_func_q[i]  <= walk_req_func;
          open_pasid_q[i] <= walk_req_pasid;
          open_vpn_q[i]   <= walk_req_vpn;
          taken = 1'b1;
        end
      end
    end
  end

  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) walk_rsp_valid && !walk_rsp_neighbour
      && !func_bit(quiesce, walk_rsp_func) |-> answer_known)
  else failed("a_answer_once");

  a_open_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && walk_req_ready |-> open_room)
  else failed("a_open_room");

  a_walk_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && walk_req_ready |-> !func_bit(func_busy, walk_req_func))
  else failed("a_walk_not_busy");

  for (genvar f = 0; f < NF; f++) begin : g_func
    a_walk_cap :
    assert property (@(posedge clk) disable iff (!rst_n) open_count[f] <= CNT_W'(WALK_CAP))
    else failed("a_walk_cap");

    a_ack_clean :
    assert property (@(posedge clk) disable iff (!rst_n) flr_ack[f] |-> quiesce[f] && !func_active[f])
    else failed("a_ack_clean");
  end

  // ==========================================================================
  // Neighbour installs
  // ==========================================================================

  ebl_fault_e neighbour_fault;

  /* verilator lint_off PINCONNECTEMPTY */
  ebl_walker_check u_nb_check (
      .level(LEVEL_1),
      .entry(neighbour_pte),
      .fault(neighbour_fault),
      .size ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  a_nb_checked :
  assert property (@(posedge clk) disable iff (!rst_n) neighbour_valid |-> neighbour_fault == FLT_NONE)
  else failed("a_nb_checked");

  a_nb_not_in_inv :
  assert property (@(posedge clk) disable iff (!rst_n)
      neighbour_valid && neighbour_ready
      |-> !(inv_valid && inv_func == neighbour_func) && !func_bit(quiesce, neighbour_func))
  else failed("a_nb_not_in_inv");

  // Invalidation drops queued installs
  a_nb_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) inv_valid
      |=> !func_bit(neighbour_held, $past(inv_func)))
  else failed("a_nb_dropped");

  // ==========================================================================
  // Leaf-line buffer
  // ==========================================================================

  // Lines only ever join a function when one is placed, so the count is
  // checked for the function of the last placed line.
  logic                    placed_q;
  logic [LEAF_LINES-1:0]   placed_line_q;
  logic [FUNC_W-1:0]       placed_func;
  int                      placed_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      placed_q <= 1'b0;
    end else begin
      placed_q <= leaf_place_valid;
    end
    placed_line_q <= leaf_place_target;
  end

  always_comb begin
    placed_func  = '0;
    placed_count = 0;
    for (int i = 0; i < LEAF_LINES; i++) begin
      if (placed_line_q[i]) begin
        placed_func = leaf_func[i];
      end
    end
    for (int i = 0; i < LEAF_LINES; i++) begin
      if (leaf_valid[i] && leaf_func[i] == placed_func) begin
        placed_count++;
      end
    end
  end

  a_leaf_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_place_valid |-> $onehot(leaf_place_target))
  else failed("a_leaf_victim");

  a_leaf_cap :
  assert property (@(posedge clk) disable iff (!rst_n) placed_q |-> placed_count <= LEAF_FUNC_CAP)
  else failed("a_leaf_cap");

  c_nb_lost :
  cover property (@(posedge clk) disable iff (!rst_n) neighbour_lost);

  // ==========================================================================
  // Internal tags
  // ==========================================================================

  // cap of the request's kind
  logic [NF-1:0] tag_cap_full;

  assign tag_cap_full = tag_req_prefetch ? tag_func_pf_full : tag_func_full;

  a_tag_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) tag_req_valid
      |-> !func_bit(tag_cap_full, tag_req_func) && !func_bit(quiesce, tag_req_func))
  else failed("a_tag_allowed");

  // The walker registers bus master enable, so a tag is asked for only if
  // the enable of its function was set in the cycle before.
  logic [NF-1:0] bme_q;

  always_ff @(posedge clk) begin
    bme_q <= bme;
  end

  a_tag_bme :
  assert property (@(posedge clk) disable iff (!rst_n) tag_req_valid
      |-> func_bit(bme_q, tag_req_func))
  else failed("a_tag_bme");

  // Tag request held or withdrawn
  a_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_req_valid && !tag_gnt
      |=> tag_req_valid ? $stable({tag_req_func, tag_req_prefetch, tag_req_addr})
      : func_bit($past(tag_req_prefetch) ? tag_func_pf_full : tag_func_full, $past(tag_req_func))
      || func_bit(quiesce, $past(tag_req_func)) || !func_bit(bme_q, $past(tag_req_func)))
  else failed("a_tag_held");

  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) tag_gnt |-> tag_req_valid)
  else failed("a_gnt_requested");

  a_tag_line :
  assert property (@(posedge clk) disable iff (!rst_n) tag_req_valid |-> tag_req_addr[5:0] == '0)
  else failed("a_tag_line");

  // Tags held from grant to answer or drop
  ebl_itag_hold_chk #(
      .NF(NF)
  ) u_tag_hold (
      .clk       (clk),
      .rst_n     (rst_n),
      .gnt       (tag_gnt),
      .gnt_tag   (tag_gnt_tag),
      .drop_valid(tag_drop_valid),
      .drop_tag  (tag_drop_tag),
      .due       (tag_due),
      .cpl_valid (cpl_valid),
      .cpl_tag   (cpl_tag)
  );

  // ==========================================================================
  // Slots of functions that cannot take a tag
  // ==========================================================================

  // A read that waits for a tag its function cannot take gives up its slot
  // within a few cycles while every slot of its kind is taken, one demand
  // walk a cycle while the park has room, so such functions never hold the
  // slots that others need.
  localparam int SLOT_COUNT = WALKS + PREFETCH_SLOTS;
  localparam int HELD_LIMIT = WALKS + 4;
  localparam int AGE_W      = $clog2(HELD_LIMIT + 2);

  logic [SLOT_COUNT-1:0]            held_waiting;
  logic [SLOT_COUNT-1:0][AGE_W-1:0] held_age;
  logic                             demand_taken;
  logic                             prefetch_taken;

  assign demand_taken   = &slot_busy[WALKS-1:0];
  assign prefetch_taken = &slot_busy[SLOT_COUNT-1:WALKS];

  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      held_waiting[s] = slot_waiting[s] && !slot_halted[s]
          && (s < WALKS ? demand_taken && park_room : prefetch_taken)
          && func_bit(s < WALKS ? tag_func_full : tag_func_pf_full, slot_func[s]);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if (!rst_n || !held_waiting[s]) begin
        held_age[s] <= '0;
      end else if (held_age[s] != '1) begin
        held_age[s] <= held_age[s] + 1'b1;
      end
    end
  end

  for (genvar s = 0; s < SLOT_COUNT; s++) begin : g_held
    a_held_slot_freed :
    assert property (@(posedge clk) disable iff (!rst_n) int'(held_age[s]) < HELD_LIMIT)
    else failed("a_held_slot_freed");
  end

  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) park_push |-> park_room)
  else failed("a_park_room");

  // ==========================================================================
  // Transmit source
  // ==========================================================================

  a_grant_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tx_gnt |-> func_bit(tx_rdy, tx_gnt_func))
  else failed("a_grant_ready");

  a_grant_bme :
  assert property (@(posedge clk) disable iff (!rst_n) tx_gnt |-> func_bit(bme, tx_gnt_func))
  else failed("a_grant_bme");

  a_read_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_req_valid |-> tx_req_len == LEN_W'(SEG_DW) && tx_req_offset == '0)
  else failed("a_read_shape");

endmodule

bind ebl_walker ebl_walker_chk #(
    .NF(NF)
) u_walker_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .quiesce           (func.quiesce),
    .bme               (func.bme),
    .flr_ack           (flr_ack),
    .func_active       (func_active),
    .walk_req_valid    (walk.req_valid),
    .walk_req_ready    (walk.req_ready),
    .walk_req_func     (walk.req_func),
    .walk_req_pasid    (walk.req_pasid),
    .walk_req_vpn      (walk.req_vpn),
    .func_busy         (walk.func_busy),
    .walk_rsp_valid    (walk.rsp_valid),
    .walk_rsp_func     (walk.rsp_func),
    .walk_rsp_pasid    (walk.rsp_pasid),
    .walk_rsp_vpn      (walk.rsp_vpn),
    .walk_rsp_neighbour(walk.rsp_neighbour),
    .neighbour_valid   (neighbour_valid),
    .neighbour_ready   (neighbour_ready),
    .neighbour_func    (neighbour_func),
    .neighbour_pte     (neighbour_pte),
    .neighbour_held    (neighbour_held),
    .neighbour_lost    (neighbour_lost),
    .inv_valid         (inv.valid),
    .inv_func          (inv.func),
    .leaf_valid        (leaf_line_valid),
    .leaf_func         (leaf_line_func),
    .leaf_place_valid  (leaf_place_valid),
    .leaf_place_target (leaf_place_target),
    .tag_req_valid     (itag.req_valid),
    .tag_req_func      (itag.req_func),
    .tag_req_prefetch  (itag.req_prefetch),
    .tag_req_addr      (itag.req_addr),
    .tag_gnt           (itag.gnt),
    .tag_gnt_tag       (itag.gnt_tag),
    .tag_drop_valid    (itag.drop_valid),
    .tag_drop_tag      (itag.drop_tag),
    .tag_func_full     (itag.func_full),
    .tag_func_pf_full  (itag.func_pf_full),
    .slot_busy         (u_slots.slot_busy),
    .slot_waiting      (read_waiting),
    .slot_halted       (slot_halted),
    .slot_func         (slot_func),
    .park_push         (u_slots.park_found && u_slots.park_room),
    .park_room         (u_slots.park_room),
    .tag_due           (itag.due),
    .cpl_valid         (icpl.valid),
    .cpl_tag           (icpl.tag),
    .tx_rdy            (tx.rdy),
    .tx_gnt            (tx.gnt),
    .tx_gnt_func       (tx.gnt_func),
    .tx_req_valid      (tx.req_valid),
    .tx_req_len        (tx.req_len),
    .tx_req_offset     (tx.req_addr[5:0])
);
