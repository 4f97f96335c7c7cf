# ============================================================================
# ebl_xfence_tlb.sby : an old translation carries the old epoch
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16
timeout 1200

[engines]
smtbmc boolector

[script]
read_slang ebl_pkg.sv ebl_func_if.sv ebl_xlate_if.sv ebl_walk_if.sv ebl_inv_if.sv ebl_ffs2.sv ebl_rr_arb.sv ebl_tlb_plru.sv ebl_tlb_array.sv ebl_tlb_miss.sv ebl_tlb.sv ebl_xfence_tlb_formal.sv --top ebl_xfence_tlb_formal
prep -top ebl_xfence_tlb_formal

[files]
../../rtl/pkg/ebl_pkg.sv
../../rtl/if/ebl_func_if.sv
../../rtl/if/ebl_xlate_if.sv
../../rtl/if/ebl_walk_if.sv
../../rtl/if/ebl_inv_if.sv
../../rtl/lib/ebl_ffs2.sv
../../rtl/lib/ebl_rr_arb.sv
../../rtl/tlb/ebl_tlb_plru.sv
../../rtl/tlb/ebl_tlb_array.sv
../../rtl/tlb/ebl_tlb_miss.sv
../../rtl/tlb/ebl_tlb.sv
ebl_xfence_tlb_formal.sv
