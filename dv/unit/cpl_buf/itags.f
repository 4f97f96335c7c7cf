../../../rtl/pkg/ebl_pkg.sv
../../../rtl/lib/ebl_ffs2.sv
../../../rtl/dma_req/ebl_dma_itags.sv
../../../dv/unit/cpl_buf/ebl_itags_tb.sv
