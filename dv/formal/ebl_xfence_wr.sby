# ============================================================================
# ebl_xfence_wr.sby : a write keeps its count until its TLPs leave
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
read_slang ebl_pkg.sv ebl_dma_pkg.sv ebl_ffs2.sv ebl_sync_fifo.sv ebl_dma_wr.sv ebl_xfence_wr_formal.sv --top ebl_xfence_wr_formal
prep -top ebl_xfence_wr_formal

[files]
../../rtl/pkg/ebl_pkg.sv
../../rtl/dma_req/ebl_dma_pkg.sv
../../rtl/lib/ebl_ffs2.sv
../../rtl/lib/ebl_sync_fifo.sv
../../rtl/dma_req/ebl_dma_wr.sv
ebl_xfence_wr_formal.sv
