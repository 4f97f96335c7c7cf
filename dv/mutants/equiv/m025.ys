# ============================================================================
# m025.ys : the select default mutant against the original, at two functions
# ============================================================================
# Run from the repository root after run.py --copy-only has laid out the copy.
# At two functions every function index register is one bit wide, so the
# select never sees an index past NF-1.

read_slang rtl/pkg/ebl_pkg.sv rtl/if/ebl_inv_if.sv rtl/if/ebl_fence_if.sv rtl/if/ebl_itag_if.sv rtl/if/ebl_icpl_if.sv rtl/if/ebl_tx_src_if.sv rtl/lib/ebl_sync_fifo.sv rtl/lib/ebl_ffs2.sv rtl/lib/ebl_rr_arb.sv rtl/lib/ebl_ram_1rw.sv rtl/lib/ebl_ram_1r1w.sv rtl/inval/ebl_inval_fetch.sv dv/mutants/equiv/ebl_inval_fetch_flat.sv --top ebl_inval_fetch_flat -G NF=2
prep -flatten -top ebl_inval_fetch_flat
rename ebl_inval_fetch_flat gold
design -stash gold
read_slang rtl/pkg/ebl_pkg.sv rtl/if/ebl_inv_if.sv rtl/if/ebl_fence_if.sv rtl/if/ebl_itag_if.sv rtl/if/ebl_icpl_if.sv rtl/if/ebl_tx_src_if.sv rtl/lib/ebl_sync_fifo.sv rtl/lib/ebl_ffs2.sv rtl/lib/ebl_rr_arb.sv rtl/lib/ebl_ram_1rw.sv rtl/lib/ebl_ram_1r1w.sv build/mutants/m025/rtl/inval/ebl_inval_fetch.sv dv/mutants/equiv/ebl_inval_fetch_flat.sv --top ebl_inval_fetch_flat -G NF=2
prep -flatten -top ebl_inval_fetch_flat
rename ebl_inval_fetch_flat gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
