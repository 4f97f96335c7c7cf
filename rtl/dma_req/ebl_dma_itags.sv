// ============================================================================
// ebl_dma_itags.sv : internal tag allocation and pool reservation
// ============================================================================

module ebl_dma_itags
  import ebl_pkg::*;
#(
    parameter int NF       = 33,
    parameter int NUM_TAGS = 512,
    parameter int ITAGS    = int_pool(NF),
    parameter int ITAG_W   = $clog2(ITAGS),
    parameter int ICNT_W   = $clog2(INT_TAG_CAP + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic reset_quar,

    // requests, walker first
    input  logic [ITAG_USERS-1:0]                    req_valid,
    input  logic [ITAG_USERS-1:0]                    req_prefetch,
    input  logic [ITAG_USERS-1:0][       FUNC_W-1:0] req_func,
    input  logic [ITAG_USERS-1:0][LINE_OFFSET_W-1:0] req_addr,
    output logic [ITAG_USERS-1:0]                    gnt,
    output logic [     TAG_W-1:0]                    gnt_tag,
    output logic [        NF-1:0]                    func_full,
    output logic [        NF-1:0]                    func_pf_full,

    // Pool state
    input  logic [ ITAGS-1:0] pool_free,
    output logic              take,
    output logic [ITAG_W-1:0] take_index,
    output logic [ TAG_W-1:0] take_tag,
    output logic [FUNC_W-1:0] take_func,

    // Taken tags before grant
    output logic [ITAG_USERS-1:0][TAG_W-1:0] busy_tag,
    input  logic [ITAG_USERS-1:0]            busy_live,

    // Withheld grant
    output logic             cancel_valid,
    output logic [TAG_W-1:0] cancel_tag,

    // Static context
    output logic                               ctx_valid,
    output logic           [        TAG_W-1:0] ctx_tag,
    output ebl_itag_dest_e                     ctx_dest,
    output logic           [       FUNC_W-1:0] ctx_func,
    output logic           [LINE_OFFSET_W-1:0] ctx_addr,

    // Returned tags and contexts
    input logic [  SEGS:0]             put_valid,
    input logic [  SEGS:0][FUNC_W-1:0] put_func,
    input logic [  SEGS:0]             put_uncounted,
    input logic [SEGS-1:0]             rel_valid,
    input logic [SEGS-1:0][FUNC_W-1:0] rel_func,

    // Tags retired by a link down
    input logic              uncount_valid,
    input logic [FUNC_W-1:0] uncount_func,

    // Per-function counts
    output logic [NF-1:0][ICNT_W-1:0] int_used,
    output logic [NF-1:0]             int_live_func
);

  localparam int FIDX_W  = (NF > 1) ? $clog2(NF) : 1;
  localparam int POOL_W  = $clog2(ITAGS + 1);
  localparam int SPARE_W = POOL_W + 1;
  localparam int FCNT_W  = $clog2(NF + 1);
  localparam int HELD_W  = POOL_W;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FIDX_W-1:0] fi(input logic [FUNC_W-1:0] f);
    return ({1'b0, f} < (FUNC_W + 1)'(NF)) ? FIDX_W'(f) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Pool reservation
  // ==========================================================================

  // Every function that holds no internal tag keeps one free tag of its own,
  // so a holder may take another only while the free tags outnumber those
  // functions. The spare count is taken from the registered state a cycle
  // old, less a take of that cycle, so it never counts a tag that is gone.
  // A function holds the tags that a link down left in quarantine too, so
  // the reservation does not count them free although the cap skips them.
  logic [ POOL_W-1:0]             free_count;
  logic [     NF-1:0][HELD_W-1:0] int_held;
  logic [ FCNT_W-1:0]             empty_funcs;
  logic [SPARE_W-1:0]             spare_q;
  logic                           spare_took_q;
  logic                           spare_ok;

  always_comb begin
    empty_funcs = '0;
    for (int f = 0; f < NF; f++) begin
      empty_funcs = empty_funcs + FCNT_W'(int_held[f] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spare_q      <= '0;
      spare_took_q <= 1'b0;
    end else begin
      spare_q      <= SPARE_W'(free_count) - SPARE_W'(empty_funcs);
      spare_took_q <= take && (int_held[fi(take_func)] != '0);
    end
  end

  assign spare_ok = ($signed(spare_q) > $signed(SPARE_W'(spare_took_q)));

  // ==========================================================================
  // Take
  // ==========================================================================

  logic [ITAG_USERS-1:0]             busy;
  logic [ITAG_USERS-1:0][FUNC_W-1:0] busy_func;
  logic [ITAG_USERS-1:0]             withdrawn;
  logic [ITAG_USERS-1:0]             at_cap;
  logic [ITAG_USERS-1:0]             held_off;
  logic [ITAG_USERS-1:0]             ready;
  logic                              prio;
  logic                              user;
  logic                              found;
  logic [ITAG_USERS-1:0]             gnt_due;
  logic [ITAG_USERS-1:0]             ctx_due;

  ebl_ffs2 #(
      .N(ITAGS)
  ) u_free_ffs (
      .vec  (pool_free),
      .found(found),
      .idx  (take_index)
  );

  // The cap counts tags taken but not yet granted, so a request of the
  // other user waits here until the grant.
  always_comb begin
    for (int u = 0; u < ITAG_USERS; u++) begin
      logic [ICNT_W-1:0] held;
      held        = int_used[fi(req_func[u])];
      at_cap[u]   = (held >= ICNT_W'(req_prefetch[u] ? INT_TAG_PF_CAP : INT_TAG_CAP));
      held_off[u] = (int_held[fi(req_func[u])] != '0) && !spare_ok;
      ready[u]    = req_valid[u] && !busy[u] && !at_cap[u] && !held_off[u];
    end
    user      = ready[1] && (prio || !ready[0]);
    take      = ready[user] && found && !reset_quar;
    take_tag  = TAG_W'(NUM_TAGS) + TAG_W'(take_index);
    take_func = req_func[user];
  end

  // ==========================================================================
  // Grant window
  // ==========================================================================

  // A tag is granted two cycles after the take, once its context is written,
  // and only if the request stayed raised the whole time and the tag is
  // still live. A tag whose grant is withheld is cancelled, whatever marked
  // it pending meanwhile, and the buffer returns it to the pool silently and
  // without quarantine, as no unit holds it and no read was ever sent.
  always_comb begin
    for (int u = 0; u < ITAG_USERS; u++) begin
      gnt[u] = gnt_due[u] && req_valid[u] && !withdrawn[u] && busy_live[u];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= '0;
      withdrawn <= '0;
      prio      <= 1'b0;
      ctx_valid <= 1'b0;
      ctx_due   <= '0;
      gnt_due   <= '0;
    end else begin
      ctx_valid <= take;
      gnt_due   <= ctx_due;
      ctx_due   <= '0;
      for (int u = 0; u < ITAG_USERS; u++) begin
        if (busy[u] && !req_valid[u]) begin
          withdrawn[u] <= 1'b1;
        end
        if (gnt_due[u]) begin
          busy[u]      <= 1'b0;
          withdrawn[u] <= 1'b0;
        end
      end
      if (take) begin
        busy[user]      <= 1'b1;
        withdrawn[user] <= 1'b0;
        prio            <= !user;
        ctx_due[user]   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      busy_func[user] <= take_func;
      busy_tag[user]  <= take_tag;
      ctx_tag         <= take_tag;
      ctx_dest        <= user ? ITAG_INVAL : ITAG_WALK;
      ctx_func        <= take_func;
      ctx_addr        <= req_addr[user];
    end
    if (ctx_valid) begin
      gnt_tag <= ctx_tag;
    end
  end

  always_comb begin
    cancel_valid = 1'b0;
    cancel_tag   = busy_tag[0];
    for (int u = 1; u >= 0; u--) begin
      if (gnt_due[u] && !gnt[u]) begin
        cancel_valid = 1'b1;
        cancel_tag   = busy_tag[u];
      end
    end
  end

  // ==========================================================================
  // Counts
  // ==========================================================================

  // A tag that a link down retired leaves the function's cap at its retire
  // and stays held until it is put back.
  logic [NF-1:0][ICNT_W-1:0] int_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= POOL_W'(ITAGS);
      int_used   <= '0;
      int_held   <= '0;
      int_live   <= '0;
    end else begin
      logic [POOL_W-1:0] free_next;
      free_next = free_count - POOL_W'(take);
      for (int p = 0; p <= SEGS; p++) begin
        free_next = free_next + POOL_W'(put_valid[p]);
      end
      free_count <= free_next;

      for (int f = 0; f < NF; f++) begin
        logic [ICNT_W-1:0] used_next;
        logic [HELD_W-1:0] held_next;
        logic [ICNT_W-1:0] live_next;
        used_next = int_used[f];
        held_next = int_held[f];
        live_next = int_live[f];
        if (take && take_func == FUNC_W'(f)) begin
          used_next = used_next + 1'b1;
          held_next = held_next + 1'b1;
          live_next = live_next + 1'b1;
        end
        for (int p = 0; p <= SEGS; p++) begin
          if (put_valid[p] && put_func[p] == FUNC_W'(f)) begin
            held_next = held_next - 1'b1;
            if (!put_uncounted[p]) begin
              used_next = used_next - 1'b1;
            end
          end
        end
        if (uncount_valid && uncount_func == FUNC_W'(f)) begin
          used_next = used_next - 1'b1;
        end
        for (int s = 0; s < SEGS; s++) begin
          if (rel_valid[s] && rel_func[s] == FUNC_W'(f)) begin
            live_next = live_next - 1'b1;
          end
        end
        int_used[f] <= used_next;
        int_held[f] <= held_next;
        int_live[f] <= live_next;
      end
    end
  end

  // A tag taken but not yet granted is left out of the full flags, so that
  // the user holds its request until the grant. A function that holds tags
  // while the pool has no spare is reported full, so the user serves other
  // functions meanwhile.
  always_comb begin
    for (int f = 0; f < NF; f++) begin
      logic [ICNT_W-1:0] granted;
      logic [HELD_W-1:0] kept;
      logic              taking;
      logic              short;
      granted = int_used[f];
      kept    = int_held[f];
      taking  = 1'b0;
      for (int u = 0; u < ITAG_USERS; u++) begin
        if (busy[u] && busy_func[u] == FUNC_W'(f)) begin
          granted = granted - 1'b1;
          kept    = kept - 1'b1;
          taking  = 1'b1;
        end
      end
      short            = !taking && kept != '0 && !spare_ok;
      int_live_func[f] = (int_live[f] != '0);
      func_full[f]     = (granted >= ICNT_W'(INT_TAG_CAP)) || short;
      func_pf_full[f]  = (granted >= ICNT_W'(INT_TAG_PF_CAP)) || short;
    end
  end

endmodule
