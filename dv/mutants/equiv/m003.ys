# ============================================================================
# m003.ys : the deficit loop bound mutant against the original
# ============================================================================
# Run from the repository root after run.py --copy-only has laid out the copy.

read_slang rtl/pkg/ebl_pkg.sv rtl/lib/ebl_ffs2.sv rtl/lib/ebl_rr_arb.sv rtl/tx_arb/ebl_tx_drr.sv  --top ebl_tx_drr -G NF=2
prep -flatten -top ebl_tx_drr
rename ebl_tx_drr gold
design -stash gold
read_slang rtl/pkg/ebl_pkg.sv rtl/lib/ebl_ffs2.sv rtl/lib/ebl_rr_arb.sv build/mutants/m003/rtl/tx_arb/ebl_tx_drr.sv  --top ebl_tx_drr -G NF=2
prep -flatten -top ebl_tx_drr
rename ebl_tx_drr gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
