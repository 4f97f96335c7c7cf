// ============================================================================
// ebl_walker_leaf.sv : buffer of the last level 1 table lines
// ============================================================================

module ebl_walker_leaf
  import ebl_pkg::*;
  import ebl_walker_pkg::*;
#(
    parameter int LINES = LEAF_LINES,
    parameter int CAP   = LEAF_FUNC_CAP
) (
    input logic clk,
    input logic rst_n,

    // page lookup
    input  logic [ FUNC_W-1:0] lookup_func,
    input  logic [PASID_W-1:0] lookup_pasid,
    input  logic [  VPN_W-1:0] lookup_vpn,
    output logic               hit,
    output logic [  ENTRY_W-1:0] hit_pte,
    output logic [  SEG_W-1:0] hit_line,

    // demand use of a hit
    input logic mark_used,

    // A line read from a level 1 table, with its PTEs unchecked. It is marked
    // used when a demand walk read it and unused when a prefetch did.
    input logic               install_valid,
    input logic               install_used,
    input logic [ FUNC_W-1:0] install_func,
    input logic [PASID_W-1:0] install_pasid,
    input logic [  VPN_W-4:0] install_line_number,
    input logic [  SEG_W-1:0] install_line,

          ebl_inv_if.dst              inv,
    input logic                       clear_valid,
    input logic          [FUNC_W-1:0] clear_func,

    // for the checker
    output logic [LINES-1:0]              line_valid,
    output logic [LINES-1:0][FUNC_W-1:0]  line_func,
    output logic                          place_valid,
    output logic [LINES-1:0]              place_target
);

  localparam int LINE_W = VPN_W - 3;
  localparam int PTES   = SEG_W / 64;
  localparam int IDX_W  = $clog2(LINES);
  localparam int CNT_W  = $clog2(LINES + 1);

  typedef struct packed {
    logic               used;
    logic [FUNC_W-1:0]  func;
    logic [PASID_W-1:0] pasid;
    logic [LINE_W-1:0]  line_number;
    logic [SEG_W-1:0]   data;
  } request_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic     [LINES-1:0]              valid_q;
  logic     [LINES-1:0]              used_q;
  logic     [LINES-1:0][ FUNC_W-1:0] func_q;
  logic     [LINES-1:0][PASID_W-1:0] pasid_q;
  logic     [LINES-1:0][ LINE_W-1:0] line_q;
  logic     [LINES-1:0][  SEG_W-1:0] data_q;

  // older_q[i][j] is set when line i was last touched before line j.
  logic     [LINES-1:0][  LINES-1:0] older_q;

  logic     [LINES-1:0]              lookup_hit;
  logic     [LINES-1:0]              inv_hit;
  logic     [ LINE_W-1:0]            range_mask;

  // registered install request
  logic                              request_valid_q;
  request_t                          request_q;
  logic                              arrive_covered;
  logic                              place_covered;

  // victim choice
  logic     [LINES-1:0]              same_key;
  logic     [LINES-1:0]              own;
  logic     [CNT_W-1:0]              own_count;
  logic                              at_cap;
  logic                              free_found;
  logic     [IDX_W-1:0]              free_index;
  logic     [LINES-1:0]              own_used_oldest;
  logic     [LINES-1:0]              own_oldest;
  logic     [LINES-1:0]              used_oldest;
  logic     [LINES-1:0]              any_oldest;
  logic     [LINES-1:0]              target;
  logic                              place;
  logic     [LINES-1:0]              placed;
  logic     [LINES-1:0]              touched;

  // Oldest member of a set
  function automatic logic [LINES-1:0] oldest(input logic [LINES-1:0] members,
                                              input logic [LINES-1:0][LINES-1:0] older);
    logic [LINES-1:0] pick;
    logic [LINES-1:0] others;
    for (int i = 0; i < LINES; i++) begin
      others  = members;
      others[i] = 1'b0;
      pick[i] = members[i] && (others & ~older[i]) == '0;
    end
    return pick;
  endfunction

  // Invalidation covers whole line
  function automatic logic covers(input logic [FUNC_W-1:0] func, input logic [PASID_W-1:0] pasid,
                                  input logic [LINE_W-1:0] line_number);
    logic match;
    match = inv.valid && func == inv.func;
    if (inv.kind == INV_PASID) begin
      match = match && pasid == inv.pasid;
    end else if (inv.kind == INV_RANGE) begin
      match = match && pasid == inv.pasid
          && ((line_number ^ inv.vpn[VPN_W-1:3]) & range_mask) == '0;
    end
    return match || (clear_valid && func == clear_func);
  endfunction

  assign line_valid = valid_q;
  assign line_func  = func_q;

  // ==========================================================================
  // Lookup
  // ==========================================================================

  always_comb begin
    hit_line = '0;
    for (int i = 0; i < LINES; i++) begin
      lookup_hit[i] = valid_q[i] && func_q[i] == lookup_func && pasid_q[i] == lookup_pasid
          && line_q[i] == lookup_vpn[VPN_W-1:3];
      if (lookup_hit[i]) begin
        hit_line = hit_line | data_q[i];
      end
    end
  end

  assign hit = |lookup_hit;

  always_comb begin
    hit_pte = '0;
    for (int p = 0; p < PTES; p++) begin
      if (lookup_vpn[ENTRY_INDEX_W-1:0] == ENTRY_INDEX_W'(p)) begin
        hit_pte = hit_line[64*p+:64];
      end
    end
  end

  // ==========================================================================
  // Invalidation
  // ==========================================================================

  // Range mask over line number
  always_comb begin
    for (int i = 0; i < LINE_W; i++) begin
      range_mask[i] = (i + 3) >= int'(inv.order);
    end
  end

  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      inv_hit[i] = valid_q[i] && covers(func_q[i], pasid_q[i], line_q[i]);
    end
  end

  // ==========================================================================
  // Install request
  // ==========================================================================

  assign arrive_covered = covers(install_func, install_pasid, install_line_number);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else begin
      request_valid_q <= install_valid && !arrive_covered;
    end
  end

  always_ff @(posedge clk) begin
    if (install_valid) begin
      request_q.used        <= install_used;
      request_q.func        <= install_func;
      request_q.pasid       <= install_pasid;
      request_q.line_number <= install_line_number;
      request_q.data        <= install_line;
    end
  end

  assign place_covered = covers(request_q.func, request_q.pasid, request_q.line_number);
  assign place = request_valid_q && !place_covered;

  // ==========================================================================
  // Victim choice
  // ==========================================================================

  always_comb begin
    own_count = '0;
    for (int i = 0; i < LINES; i++) begin
      same_key[i] = valid_q[i] && func_q[i] == request_q.func && pasid_q[i] == request_q.pasid
          && line_q[i] == request_q.line_number;
      own[i] = valid_q[i] && func_q[i] == request_q.func;
      own_count = own_count + CNT_W'(own[i]);
    end
  end

  assign at_cap = own_count >= CNT_W'(CAP);

  ebl_ffs2 #(
      .N(LINES)
  ) u_free_ffs (
      .vec  (~valid_q),
      .found(free_found),
      .idx  (free_index)
  );

  assign own_used_oldest = oldest(own & used_q, older_q);
  assign own_oldest      = oldest(own, older_q);
  assign used_oldest     = oldest(valid_q & used_q, older_q);
  assign any_oldest      = oldest(valid_q, older_q);

  // The same line is rewritten in place. A function at its cap replaces one
  // of its own lines, else a free line is taken, else the oldest used line,
  // whose PTEs went to the TLB, else the oldest unused prefetched line.
  always_comb begin
    target = '0;
    if (|same_key) begin
      target = same_key;
    end else if (at_cap) begin
      target = (|own_used_oldest) ? own_used_oldest : own_oldest;
    end else if (free_found) begin
      target[free_index] = 1'b1;
    end else if (|used_oldest) begin
      target = used_oldest;
    end else begin
      target = any_oldest;
    end
  end

  assign place_valid  = place;
  assign place_target = target;

  // ==========================================================================
  // Line state
  // ==========================================================================

  // Install wins over drop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      used_q  <= '0;
    end else begin
      for (int i = 0; i < LINES; i++) begin
        if (place && target[i]) begin
          valid_q[i] <= 1'b1;
          used_q[i]  <= request_q.used;
        end else if (inv_hit[i]) begin
          valid_q[i] <= 1'b0;
        end else if (mark_used && lookup_hit[i]) begin
          used_q[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LINES; i++) begin
      if (place && target[i]) begin
        func_q[i]  <= request_q.func;
        pasid_q[i] <= request_q.pasid;
        line_q[i]  <= request_q.line_number;
        data_q[i]  <= request_q.data;
      end
    end
  end

  // A touched line becomes the youngest, an install after a use in the
  // same cycle. The order starts by index so that it is total, and the
  // diagonal is never read.
  assign placed  = place ? target : '0;
  assign touched = mark_used ? lookup_hit : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < LINES; i++) begin
        older_q[i] <= ~((LINES)'(1) << i) & ~(((LINES)'(1) << i) - 1'b1);
      end
    end else begin
      for (int i = 0; i < LINES; i++) begin
        if (placed[i]) begin
          older_q[i] <= '0;
        end else if (touched[i]) begin
          older_q[i] <= placed;
        end else begin
          older_q[i] <= older_q[i] | placed | touched;
        end
      end
    end
  end

endmodule
