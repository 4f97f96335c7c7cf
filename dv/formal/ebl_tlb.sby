# ============================================================================
# ebl_tlb.sby : no TLB hit after an invalidation of the page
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
read_slang ebl_pkg.sv ebl_inv_if.sv ebl_ffs2.sv ebl_tlb_plru_any.sv ebl_tlb_array.sv ebl_tlb_formal.sv --top ebl_tlb_formal
prep -top ebl_tlb_formal

[files]
../../rtl/pkg/ebl_pkg.sv
../../rtl/if/ebl_inv_if.sv
../../rtl/lib/ebl_ffs2.sv
ebl_tlb_plru_any.sv
../../rtl/tlb/ebl_tlb_array.sv
ebl_tlb_formal.sv
