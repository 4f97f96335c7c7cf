// ============================================================================
// ebl_walker_check.sv : checks of one table entry
// ============================================================================

module ebl_walker_check
  import ebl_pkg::*;
  import ebl_walker_pkg::*;
(
    input  logic           [LEVEL_W-1:0] level,
    input  logic           [ENTRY_W-1:0] entry,
    output ebl_fault_e                   fault,
    output ebl_page_size_e               size
);

  // First failing check wins
  always_comb begin
    fault = FLT_NONE;
    size  = PAGE_4K;
    if (!entry[PTE_V]) begin
      fault = FLT_PTE_INV;
    end else if ((entry & PTE_RSVD_MASK) != '0) begin
      fault = FLT_PTE_RSVD;
    end else if (level >= LEVEL_3 && entry[PTE_LEAF]) begin
      fault = FLT_LEVEL;
    end else if (level == LEVEL_1 && !entry[PTE_LEAF]) begin
      fault = FLT_LEVEL;
    end else if (!entry[PTE_LEAF]) begin
      if ((entry & PTE_TABLE_RSVD) != '0) begin
        fault = FLT_PTE_RSVD;
      end
    end else if (level == LEVEL_2) begin
      size = PAGE_2M;
      if (entry[PTE_SIZE64K] || (entry & PTE_2M_RSVD) != '0) begin
        fault = FLT_PTE_RSVD;
      end
    end else if (entry[PTE_SIZE64K]) begin
      size = PAGE_64K;
      if ((entry & PTE_64K_RSVD) != '0) begin
        fault = FLT_PTE_RSVD;
      end
    end
  end

endmodule
