# ============================================================================
# ebl_fence.sby : epoch counts of the DMA requester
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
read_slang ebl_pkg.sv ebl_dma_pkg.sv ebl_dma_fence.sv ebl_fence_formal.sv --top ebl_fence_formal
prep -top ebl_fence_formal

[files]
../../rtl/pkg/ebl_pkg.sv
../../rtl/dma_req/ebl_dma_pkg.sv
../../rtl/dma_req/ebl_dma_fence.sv
ebl_fence_formal.sv
