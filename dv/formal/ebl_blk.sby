# ============================================================================
# ebl_blk.sby : read blocks handed out once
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
read_slang ebl_pkg.sv ebl_ffs2.sv ebl_dma_blk.sv ebl_blk_formal.sv --top ebl_blk_formal
prep -top ebl_blk_formal

[files]
../../rtl/pkg/ebl_pkg.sv
../../rtl/lib/ebl_ffs2.sv
../../rtl/dma_req/ebl_dma_blk.sv
ebl_blk_formal.sv
