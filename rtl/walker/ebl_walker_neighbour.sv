// ============================================================================
// ebl_walker_neighbour.sv : queued TLB installs of a used leaf line
// ============================================================================

module ebl_walker_neighbour
  import ebl_pkg::*;
  import ebl_walker_pkg::*;
#(
    parameter int NF    = 33,
    parameter int LINES = NEIGHBOUR_LINES
) (
    input logic clk,
    input logic rst_n,

    // demand line reads
    input logic               done_valid,
    input logic [ FUNC_W-1:0] done_func,
    input logic [PASID_W-1:0] done_pasid,
    input logic [  VPN_W-1:0] done_vpn,
    input logic [  SEG_W-1:0] done_line,

    // leaf-line buffer hits
    input logic               hit_valid,
    input logic [ FUNC_W-1:0] hit_func,
    input logic [PASID_W-1:0] hit_pasid,
    input logic [  VPN_W-1:0] hit_vpn,
    input logic [  SEG_W-1:0] hit_line,

    // Installs, one per cycle
    output logic                         install_valid,
    input  logic                         install_ready,
    output logic           [ FUNC_W-1:0] install_func,
    output logic           [PASID_W-1:0] install_pasid,
    output logic           [  VPN_W-1:0] install_vpn,
    output ebl_page_size_e               install_size,
    output logic           [  PFN_W-1:0] install_pfn,
    output logic                         install_read,
    output logic                         install_write,
    output logic                         install_ns,

          ebl_inv_if.dst              inv,
    input logic                       clear_valid,
    input logic          [FUNC_W-1:0] clear_func,
    input logic          [    NF-1:0] quiesce,

    // Used line not queued
    output logic lost,

    // checker signals
    output logic [ENTRY_W-1:0] install_pte,
    output logic [   NF-1:0] held
);

  localparam int PTES   = SEG_W / ENTRY_W;
  localparam int LINE_W = VPN_W - 3;
  localparam int IDX_W  = (LINES > 1) ? $clog2(LINES) : 1;

  // Ring pointers wrap by overflow
  if (LINES != (1 << IDX_W)) begin : g_lines_check
    $error("LINES must be a power of two");
  end

  typedef struct packed {
    logic               valid;
    logic [FUNC_W-1:0]  func;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0]   vpn;
    logic [SEG_W-1:0]   line;
  } source_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  source_t                                         done_q;
  source_t                                         hit_q;
  logic                                            done_keep;
  logic                                            hit_keep;
  logic    [PTES-1:0]                              done_mask;
  logic    [PTES-1:0]                              hit_mask;
  logic    [ENTRY_W-1:0]                           done_demand;
  logic    [ENTRY_W-1:0]                           hit_demand;

  // queued lines
  logic    [LINES-1:0][           PTES-1:0]              mask_q;
  logic    [LINES-1:0][         FUNC_W-1:0]              func_q;
  logic    [LINES-1:0][        PASID_W-1:0]              pasid_q;
  logic    [LINES-1:0][         LINE_W-1:0]              line_q;
  logic    [LINES-1:0][           PTES-1:0][ENTRY_W-1:0] pte_q;

  logic    [LINES-1:0]                             live;
  logic    [LINES-1:0]                             dropped;
  logic                                            done_same;
  logic                                            hit_same;
  logic                                            done_write;
  logic                                            hit_write;
  logic    [IDX_W-1:0]                             done_slot;
  logic    [IDX_W-1:0]                             hit_slot;

  // entry ring
  logic    [IDX_W-1:0]                             head_q;
  logic    [IDX_W-1:0]                             tail_q;
  logic    [IDX_W:0]                               count_q;
  logic    [IDX_W:0]                               room;
  logic                                            head_done;

  logic                                            pick_valid;
  logic    [IDX_W-1:0]                             pick_index;
  logic    [PTES-1:0]                              pick_mask;
  logic                                            pte_found;
  logic    [ENTRY_INDEX_W-1:0]                     pte_index;
  logic    [      ENTRY_W-1:0]                     pte;
  logic                                            take;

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

  // Invalidation or reset drops installs
  function automatic logic cleared(input logic [FUNC_W-1:0] func);
    return (inv.valid && inv.func == func) || (clear_valid && clear_func == func)
        || func_bit(quiesce, func);
  endfunction

  // ==========================================================================
  // Sources, registered
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q.valid <= 1'b0;
      hit_q.valid  <= 1'b0;
    end else begin
      done_q.valid <= done_valid && !cleared(done_func);
      hit_q.valid  <= hit_valid && !cleared(hit_func);
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid) begin
      done_q.func  <= done_func;
      done_q.pasid <= done_pasid;
      done_q.vpn   <= done_vpn;
      done_q.line  <= done_line;
    end
    if (hit_valid) begin
      hit_q.func  <= hit_func;
      hit_q.pasid <= hit_pasid;
      hit_q.vpn   <= hit_vpn;
      hit_q.line  <= hit_line;
    end
  end

  // ==========================================================================
  // Check and queue
  // ==========================================================================

  always_comb begin
    done_demand = '0;
    hit_demand  = '0;
    for (int p = 0; p < PTES; p++) begin
      if (done_q.vpn[ENTRY_INDEX_W-1:0] == ENTRY_INDEX_W'(p)) begin
        done_demand = done_q.line[ENTRY_W*p+:ENTRY_W];
      end
      if (hit_q.vpn[ENTRY_INDEX_W-1:0] == ENTRY_INDEX_W'(p)) begin
        hit_demand = hit_q.line[ENTRY_W*p+:ENTRY_W];
      end
    end
  end

  // A PTE that fails a check is never queued, nor is the demanded one. The
  // 64 KB entries of a line all map the demanded page when it is a 64 KB
  // page, so they are skipped then.
  for (genvar p = 0; p < PTES; p++) begin : g_check
    ebl_fault_e done_fault;
    ebl_fault_e hit_fault;

    /* verilator lint_off PINCONNECTEMPTY */
    ebl_walker_check u_done_check (
        .level(LEVEL_1),
        .entry(done_q.line[ENTRY_W*p+:ENTRY_W]),
        .fault(done_fault),
        .size ()
    );

    ebl_walker_check u_hit_check (
        .level(LEVEL_1),
        .entry(hit_q.line[ENTRY_W*p+:ENTRY_W]),
        .fault(hit_fault),
        .size ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign done_mask[p] = done_fault == FLT_NONE
        && done_q.vpn[ENTRY_INDEX_W-1:0] != ENTRY_INDEX_W'(p)
        && !(done_demand[PTE_SIZE64K] && done_q.line[ENTRY_W*p+PTE_SIZE64K]);
    assign hit_mask[p] = hit_fault == FLT_NONE
        && hit_q.vpn[ENTRY_INDEX_W-1:0] != ENTRY_INDEX_W'(p)
        && !(hit_demand[PTE_SIZE64K] && hit_q.line[ENTRY_W*p+PTE_SIZE64K]);
  end

  // A line already queued under the same key installs the same PTEs, so a
  // second use of it while queued adds nothing.
  always_comb begin
    done_same = 1'b0;
    hit_same  = done_q.valid && done_q.func == hit_q.func && done_q.pasid == hit_q.pasid
        && done_q.vpn[VPN_W-1:3] == hit_q.vpn[VPN_W-1:3];
    for (int i = 0; i < LINES; i++) begin
      live[i]    = mask_q[i] != '0;
      dropped[i] = live[i] && cleared(func_q[i]);
      if (live[i] && func_q[i] == done_q.func && pasid_q[i] == done_q.pasid
          && line_q[i] == done_q.vpn[VPN_W-1:3]) begin
        done_same = 1'b1;
      end
      if (live[i] && func_q[i] == hit_q.func && pasid_q[i] == hit_q.pasid
          && line_q[i] == hit_q.vpn[VPN_W-1:3]) begin
        hit_same = 1'b1;
      end
    end
  end

  assign done_keep = done_q.valid && !cleared(done_q.func) && (|done_mask) && !done_same;
  assign hit_keep  = hit_q.valid && !cleared(hit_q.func) && (|hit_mask) && !hit_same;

  // Completion first, then buffer hit
  assign room = (IDX_W + 1)'(LINES) - count_q;

  always_comb begin
    done_write = done_keep && room != '0;
    done_slot  = tail_q;
    hit_write  = hit_keep && room > (IDX_W + 1)'(done_write);
    hit_slot   = tail_q + IDX_W'(done_write);
  end

  assign lost = (done_keep && !done_write) || (hit_keep && !hit_write);

  // ==========================================================================
  // Installs
  // ==========================================================================

  // The head entry installs its PTEs lowest first. An entry emptied by its
  // last install or by an invalidation leaves the ring at the head.
  assign pick_index = head_q;
  assign pick_valid = count_q != '0;
  assign head_done  = pick_valid && (pick_mask == '0 || (take && pick_mask == (PTES'(1) << pte_index)));

  always_comb begin
    pick_mask     = '0;
    install_func  = '0;
    install_pasid = '0;
    install_vpn   = '0;
    for (int i = 0; i < LINES; i++) begin
      if (pick_index == IDX_W'(i)) begin
        pick_mask     = mask_q[i];
        install_func  = func_q[i];
        install_pasid = pasid_q[i];
        install_vpn   = {line_q[i], 3'b000};
      end
    end
    pte_found = pick_mask != '0;
    pte_index = '0;
    for (int p = PTES - 1; p >= 0; p--) begin
      if (pick_mask[p]) begin
        pte_index = 3'(p);
      end
    end
    pte = '0;
    for (int i = 0; i < LINES; i++) begin
      for (int p = 0; p < PTES; p++) begin
        if (pick_index == IDX_W'(i) && pte_index == 3'(p)) begin
          pte = pte_q[i][p];
        end
      end
    end
    install_vpn[ENTRY_INDEX_W-1:0] = pte_index;
  end

  // Hold installs on invalidation
  assign install_valid = pick_valid && pte_found && !cleared(install_func);
  assign install_size  = pte[PTE_SIZE64K] ? PAGE_64K : PAGE_4K;
  assign install_pfn   = pte[PTE_ADDR_HI:PTE_ADDR_LO];
  assign install_read  = pte[PTE_R];
  assign install_write = pte[PTE_W];
  assign install_ns    = pte[PTE_NS];
  assign take          = install_valid && install_ready;
  assign install_pte   = pte;

  always_comb begin
    held = '0;
    for (int f = 0; f < NF; f++) begin
      held[f] = (done_q.valid && done_q.func == FUNC_W'(f))
          || (hit_q.valid && hit_q.func == FUNC_W'(f));
      for (int i = 0; i < LINES; i++) begin
        if (live[i] && func_q[i] == FUNC_W'(f)) begin
          held[f] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Entry state
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + IDX_W'(head_done);
      tail_q  <= tail_q + IDX_W'(done_write) + IDX_W'(hit_write);
      count_q <= count_q + (IDX_W + 1)'(done_write) + (IDX_W + 1)'(hit_write)
          - (IDX_W + 1)'(head_done);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else begin
      for (int i = 0; i < LINES; i++) begin
        if (dropped[i]) begin
          mask_q[i] <= '0;
        end else if (take && pick_index == IDX_W'(i)) begin
          mask_q[i][pte_index] <= 1'b0;
        end
        if (done_write && done_slot == IDX_W'(i)) begin
          mask_q[i] <= done_mask;
        end
        if (hit_write && hit_slot == IDX_W'(i)) begin
          mask_q[i] <= hit_mask;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LINES; i++) begin
      if (done_write && done_slot == IDX_W'(i)) begin
        func_q[i]  <= done_q.func;
        pasid_q[i] <= done_q.pasid;
        line_q[i]  <= done_q.vpn[VPN_W-1:3];
        for (int p = 0; p < PTES; p++) begin
          pte_q[i][p] <= done_q.line[ENTRY_W*p+:ENTRY_W];
        end
      end
      if (hit_write && hit_slot == IDX_W'(i)) begin
        func_q[i]  <= hit_q.func;
        pasid_q[i] <= hit_q.pasid;
        line_q[i]  <= hit_q.vpn[VPN_W-1:3];
        for (int p = 0; p < PTES; p++) begin
          pte_q[i][p] <= hit_q.line[ENTRY_W*p+:ENTRY_W];
        end
      end
    end
  end

endmodule
