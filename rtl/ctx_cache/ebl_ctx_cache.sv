// ============================================================================
// ebl_ctx_cache.sv : PASID-table entry cache for the walker
// ============================================================================

module ebl_ctx_cache
  import ebl_pkg::*;
#(
    parameter int NF = 33
) (
    input  logic                     clk,
    input  logic                     rst_n,
           ebl_func_if.unit          func,
    output logic            [NF-1:0] flr_ack,
           ebl_ctx_if.cache          ctx,
           ebl_inv_if.dst            inv
);

  localparam int CLEAR_W = (NF > 1) ? $clog2(NF) : 1;
  localparam int ENTRY_W = 64;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // entries
  logic [CTX_ENTRIES-1:0]              valid_q;
  logic [CTX_ENTRIES-1:0][ FUNC_W-1:0] func_q;
  logic [CTX_ENTRIES-1:0][PASID_W-1:0] pasid_q;
  logic [CTX_ENTRIES-1:0][ENTRY_W-1:0] entry_q;

  // lookup stages
  logic                                lookup_valid_q;
  logic [     FUNC_W-1:0]              lookup_func_q;
  logic [    PASID_W-1:0]              lookup_pasid_q;
  logic [CTX_ENTRIES-1:0]              lookup_hit;
  logic [    ENTRY_W-1:0]              lookup_entry;
  logic                                rsp_valid_q;
  logic                                rsp_hit_q;
  logic [    ENTRY_W-1:0]              rsp_entry_q;

  // install and invalidation
  logic [CTX_ENTRIES-1:0]              install_match;
  logic [CTX_ENTRIES-1:0]              inv_hit;
  logic [CTX_ENTRIES-1:0]              clear_hit;
  logic [CTX_ENTRIES-1:0]              target;
  logic                                install_covered;
  logic                                install_do;
  logic                                install_valid_q;
  logic                                incoming_covered;
  logic [     FUNC_W-1:0]              install_func_q;
  logic [    PASID_W-1:0]              install_pasid_q;
  logic [    ENTRY_W-1:0]              install_entry_q;
  logic                                install_quiesced;

  // function reset
  logic [         NF-1:0]              cleared_q;
  logic                                clear_valid;
  logic [    CLEAR_W-1:0]              clear_index;
  logic [     FUNC_W-1:0]              clear_func;

  // ==========================================================================
  // Lookup
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= ctx.lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctx.lookup_valid) begin
      lookup_func_q  <= ctx.lookup_func;
      lookup_pasid_q <= ctx.lookup_pasid;
    end
  end

  // Lookup
  always_comb begin
    lookup_entry = '0;
    for (int i = 0; i < CTX_ENTRIES; i++) begin
      lookup_hit[i] = valid_q[i] && func_q[i] == lookup_func_q && pasid_q[i] == lookup_pasid_q;
      if (lookup_hit[i]) begin
        lookup_entry = lookup_entry | entry_q[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= lookup_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_q) begin
      rsp_hit_q   <= |lookup_hit;
      rsp_entry_q <= lookup_entry;
    end
  end

  assign ctx.rsp_valid = rsp_valid_q;
  assign ctx.rsp_hit   = rsp_hit_q;
  assign ctx.rsp_entry = rsp_entry_q;

  // ==========================================================================
  // Invalidation and function reset
  // ==========================================================================

  always_comb begin
    for (int i = 0; i < CTX_ENTRIES; i++) begin
      inv_hit[i] = inv.valid && inv.kind != INV_RANGE && func_q[i] == inv.func
          && (inv.kind == INV_FUNC || pasid_q[i] == inv.pasid);
      clear_hit[i] = clear_valid && func_q[i] == clear_func;
    end
  end

  // An install is registered before it is written, because the walker
  // forms it late in its cycle, so an invalidation in either cycle covers it.
  assign incoming_covered = inv.valid && inv.kind != INV_RANGE && ctx.install_func == inv.func
      && (inv.kind == INV_FUNC || ctx.install_pasid == inv.pasid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      install_valid_q <= 1'b0;
    end else begin
      install_valid_q <= ctx.install_valid && !incoming_covered;
    end
  end

  always_ff @(posedge clk) begin
    if (ctx.install_valid) begin
      install_func_q  <= ctx.install_func;
      install_pasid_q <= ctx.install_pasid;
      install_entry_q <= ctx.install_entry;
    end
  end

  assign install_covered = inv.valid && inv.kind != INV_RANGE && install_func_q == inv.func
      && (inv.kind == INV_FUNC || install_pasid_q == inv.pasid);

  // No install in function reset
  always_comb begin
    install_quiesced = 1'b0;
    for (int f = 0; f < NF; f++) begin
      if (install_func_q == FUNC_W'(f)) begin
        install_quiesced = func.quiesce[f];
      end
    end
  end

  assign install_do = install_valid_q && !install_covered && !install_quiesced;

  // ==========================================================================
  // Install
  // ==========================================================================

  // Install target
  always_comb begin
    for (int i = 0; i < CTX_ENTRIES; i++) begin
      install_match[i] = valid_q[i] && func_q[i] == install_func_q && pasid_q[i] == install_pasid_q;
    end
  end

  ebl_fill_slots #(
      .N(CTX_ENTRIES)
  ) u_fill (
      .clk     (clk),
      .rst_n   (rst_n),
      .install (install_do),
      .same_key(install_match),
      .drop    (inv_hit | clear_hit),
      .valid   (valid_q),
      .target  (target)
  );

  always_ff @(posedge clk) begin
    for (int i = 0; i < CTX_ENTRIES; i++) begin
      if (install_do && target[i]) begin
        func_q[i]  <= install_func_q;
        pasid_q[i] <= install_pasid_q;
        entry_q[i] <= install_entry_q;
      end
    end
  end

  // ==========================================================================
  // Function reset
  // ==========================================================================

  ebl_ffs2 #(
      .N(NF)
  ) u_clear_ffs (
      .vec  (func.quiesce & ~cleared_q),
      .found(clear_valid),
      .idx  (clear_index)
  );

  assign clear_func = FUNC_W'(clear_index);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared_q <= '0;
    end else begin
      for (int f = 0; f < NF; f++) begin
        cleared_q[f] <= func.quiesce[f]
            && (cleared_q[f] || (clear_valid && clear_func == FUNC_W'(f)));
      end
    end
  end

  assign flr_ack = cleared_q & func.quiesce;

endmodule
