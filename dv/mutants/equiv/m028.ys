# ============================================================================
# m028.ys : the descriptor count loop bound mutant against the original
# ============================================================================
# Run from the repository root after run.py --copy-only has laid out the copy.

read_slang rtl/pkg/ebl_pkg.sv rtl/lib/ebl_sync_fifo.sv rtl/lib/ebl_ffs2.sv rtl/lib/ebl_rr_arb.sv rtl/lib/ebl_ram_1rw.sv rtl/lib/ebl_ram_1r1w.sv rtl/dma_req/ebl_dma_desc.sv --top ebl_dma_desc -G NF=2
prep -flatten -top ebl_dma_desc
rename ebl_dma_desc gold
design -stash gold
read_slang rtl/pkg/ebl_pkg.sv rtl/lib/ebl_sync_fifo.sv rtl/lib/ebl_ffs2.sv rtl/lib/ebl_rr_arb.sv rtl/lib/ebl_ram_1rw.sv rtl/lib/ebl_ram_1r1w.sv build/mutants/m028/rtl/dma_req/ebl_dma_desc.sv --top ebl_dma_desc -G NF=2
prep -flatten -top ebl_dma_desc
rename ebl_dma_desc gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
