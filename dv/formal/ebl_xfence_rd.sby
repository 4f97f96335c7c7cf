# ============================================================================
# ebl_xfence_rd.sby : a read's count moves to its tags and epoch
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
smtbmc yices

[script]
read_slang ebl_pkg.sv ebl_dma_pkg.sv ebl_sync_fifo.sv ebl_dma_rd_split.sv ebl_dma_rd.sv ebl_xfence_rd_formal.sv --top ebl_xfence_rd_formal
prep -top ebl_xfence_rd_formal

[files]
../../rtl/pkg/ebl_pkg.sv
../../rtl/dma_req/ebl_dma_pkg.sv
../../rtl/lib/ebl_sync_fifo.sv
../../rtl/dma_req/ebl_dma_rd_split.sv
../../rtl/dma_req/ebl_dma_rd.sv
ebl_xfence_rd_formal.sv
