// ============================================================================
// ebl_ffs2.sv : two-level find-first, lowest index wins
// ============================================================================

module ebl_ffs2 #(
    parameter int N      = 64,
    parameter int IDX_W  = (N > 1) ? $clog2(N) : 1,
    parameter int GROUP  = 8,
    parameter int GROUPS = (N + GROUP - 1) / GROUP
) (
    input  logic [    N-1:0] vec,
    output logic             found,
    output logic [IDX_W-1:0] idx
);

  localparam int PAD_W       = GROUPS * GROUP;
  localparam int GROUP_SEL_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int SUB_W       = $clog2(GROUP);

  logic [            PAD_W-1:0]            padded;
  logic [           GROUPS-1:0]            group_any;
  logic [ (1<<GROUP_SEL_W)-1:0][SUB_W-1:0] group_idx;
  logic [      GROUP_SEL_W-1:0]            first_group;
  // Upper index bits stay unused when N is not a multiple of the group.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GROUP_SEL_W+SUB_W-1:0]            full_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  if ((GROUP & (GROUP - 1)) != 0) begin : g_group_check
    $error("ebl_ffs2 GROUP must be a power of two");
  end

  assign padded = PAD_W'(vec);

  // first level, inside each group
  always_comb begin
    group_idx = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |padded[g*GROUP+:GROUP];
      for (int b = GROUP - 1; b >= 0; b--) begin
        if (padded[g*GROUP+b]) begin
          group_idx[g] = SUB_W'(b);
        end
      end
    end
  end

  // second level, across groups
  always_comb begin
    first_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        first_group = GROUP_SEL_W'(g);
      end
    end
  end

  assign found = |group_any;
  assign full_idx = {first_group, group_idx[first_group]};
  assign idx = IDX_W'(full_idx);

endmodule
