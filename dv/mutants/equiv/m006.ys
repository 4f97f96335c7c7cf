# ============================================================================
# m006.ys : the miss-cap loop bound mutant against the original
# ============================================================================
# Run from the repository root after run.py --copy-only has laid out the copy.

read_slang rtl/pkg/ebl_pkg.sv rtl/if/ebl_inv_if.sv rtl/lib/ebl_ffs2.sv rtl/lib/ebl_rr_arb.sv rtl/lib/ebl_sync_fifo.sv rtl/tlb/ebl_tlb_miss.sv dv/mutants/equiv/ebl_tlb_miss_flat.sv --top ebl_tlb_miss_flat -G NF=2
prep -flatten -top ebl_tlb_miss_flat
rename ebl_tlb_miss_flat gold
design -stash gold
read_slang rtl/pkg/ebl_pkg.sv rtl/if/ebl_inv_if.sv rtl/lib/ebl_ffs2.sv rtl/lib/ebl_rr_arb.sv rtl/lib/ebl_sync_fifo.sv build/mutants/m006/rtl/tlb/ebl_tlb_miss.sv dv/mutants/equiv/ebl_tlb_miss_flat.sv --top ebl_tlb_miss_flat -G NF=2
prep -flatten -top ebl_tlb_miss_flat
rename ebl_tlb_miss_flat gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
