# ============================================================================
# ebl_blocks.sby : reserved blocks handed out once until freed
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
read_slang ebl_pkg.sv ebl_dma_pkg.sv ebl_ram_1r1w.sv ebl_dma_blk.sv ebl_blocks_formal.sv --top ebl_blocks_formal
prep -top ebl_blocks_formal

[files]
../../rtl/pkg/ebl_pkg.sv
../../rtl/dma_req/ebl_dma_pkg.sv
../../rtl/lib/ebl_ram_1r1w.sv
../../rtl/dma_req/ebl_dma_blk.sv
ebl_blocks_formal.sv
