# ============================================================================
# m011.ys : the install-match loop bound mutant against the original
# ============================================================================
# Run from the repository root after run.py --copy-only has laid out the copy.

read_slang rtl/pkg/ebl_pkg.sv rtl/if/ebl_func_if.sv rtl/if/ebl_ctx_if.sv rtl/if/ebl_inv_if.sv rtl/lib/ebl_ffs2.sv rtl/lib/ebl_fill_slots.sv rtl/lib/ebl_rr_arb.sv rtl/ctx_cache/ebl_ctx_cache.sv dv/mutants/equiv/ebl_ctx_cache_flat.sv --top ebl_ctx_cache_flat -G NF=2
prep -flatten -top ebl_ctx_cache_flat
rename ebl_ctx_cache_flat gold
design -stash gold
read_slang rtl/pkg/ebl_pkg.sv rtl/if/ebl_func_if.sv rtl/if/ebl_ctx_if.sv rtl/if/ebl_inv_if.sv rtl/lib/ebl_ffs2.sv rtl/lib/ebl_fill_slots.sv rtl/lib/ebl_rr_arb.sv build/mutants/m011/rtl/ctx_cache/ebl_ctx_cache.sv dv/mutants/equiv/ebl_ctx_cache_flat.sv --top ebl_ctx_cache_flat -G NF=2
prep -flatten -top ebl_ctx_cache_flat
rename ebl_ctx_cache_flat gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
