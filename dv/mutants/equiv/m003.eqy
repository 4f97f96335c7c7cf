# ============================================================================
# m003.eqy : the deficit loop bound mutant against the original
# ============================================================================
# Run from the repository root after run.py --copy-only has laid out the copy.

[gold]
read_slang rtl/pkg/ebl_pkg.sv rtl/lib/ebl_ffs2.sv rtl/lib/ebl_rr_arb.sv rtl/tx_arb/ebl_tx_drr.sv --top ebl_tx_drr -G NF=4
prep -top ebl_tx_drr

[gate]
read_slang rtl/pkg/ebl_pkg.sv rtl/lib/ebl_ffs2.sv rtl/lib/ebl_rr_arb.sv build/mutants/m003/rtl/tx_arb/ebl_tx_drr.sv --top ebl_tx_drr -G NF=4
prep -top ebl_tx_drr

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
