# ============================================================================
# ebl_xfence_rdt.sby : a read keeps its count until its tags return
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 26
cover: skip 18
timeout 1200

[engines]
prove: smtbmc yices
cover: btor btormc

[script]
prove: read_slang ebl_pkg.sv ebl_dma_pkg.sv ebl_ffs2.sv ebl_dma_itags.sv ebl_dma_tags.sv ebl_xfence_rdt_formal.sv --top ebl_xfence_rdt_formal
cover: read_slang -D COVER ebl_pkg.sv ebl_dma_pkg.sv ebl_ffs2.sv ebl_dma_itags.sv ebl_dma_tags.sv ebl_xfence_rdt_formal.sv --top ebl_xfence_rdt_formal
prep -top ebl_xfence_rdt_formal

[files]
../../rtl/pkg/ebl_pkg.sv
../../rtl/dma_req/ebl_dma_pkg.sv
../../rtl/lib/ebl_ffs2.sv
../../rtl/dma_req/ebl_dma_itags.sv
../../rtl/dma_req/ebl_dma_tags.sv
ebl_xfence_rdt_formal.sv
ebl_tags_harness.svh
