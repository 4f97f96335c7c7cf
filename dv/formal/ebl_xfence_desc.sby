# ============================================================================
# ebl_xfence_desc.sby : a hit reaches its engine under its answer's epoch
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
read_slang ebl_pkg.sv ebl_dma_pkg.sv ebl_ffs2.sv ebl_rr_arb.sv ebl_ram_1r1w.sv ebl_dma_xsched.sv ebl_dma_desc.sv ebl_xfence_desc_formal.sv --top ebl_xfence_desc_formal
prep -top ebl_xfence_desc_formal

[files]
../../rtl/pkg/ebl_pkg.sv
../../rtl/dma_req/ebl_dma_pkg.sv
../../rtl/lib/ebl_ffs2.sv
../../rtl/lib/ebl_rr_arb.sv
../../rtl/lib/ebl_ram_1r1w.sv
../../rtl/dma_req/ebl_dma_xsched.sv
../../rtl/dma_req/ebl_dma_desc.sv
ebl_xfence_desc_formal.sv
