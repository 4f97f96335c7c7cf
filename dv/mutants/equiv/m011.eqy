# ============================================================================
# m011.eqy : the install-match loop bound mutant against the original
# ============================================================================
# Run from the repository root after run.py --copy-only has laid out the copy.

[gold]
read_slang rtl/pkg/ebl_pkg.sv rtl/if/ebl_func_if.sv rtl/if/ebl_ctx_if.sv rtl/if/ebl_inv_if.sv rtl/lib/ebl_ffs2.sv rtl/lib/ebl_rr_arb.sv rtl/ctx_cache/ebl_ctx_cache.sv dv/mutants/equiv/ebl_ctx_cache_flat.sv --top ebl_ctx_cache_flat -G NF=2
prep -top ebl_ctx_cache_flat
flatten

[gate]
read_slang rtl/pkg/ebl_pkg.sv rtl/if/ebl_func_if.sv rtl/if/ebl_ctx_if.sv rtl/if/ebl_inv_if.sv rtl/lib/ebl_ffs2.sv rtl/lib/ebl_rr_arb.sv build/mutants/m011/rtl/ctx_cache/ebl_ctx_cache.sv dv/mutants/equiv/ebl_ctx_cache_flat.sv --top ebl_ctx_cache_flat -G NF=2
prep -top ebl_ctx_cache_flat
flatten

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
