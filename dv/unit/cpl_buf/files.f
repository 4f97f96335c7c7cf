../../../rtl/pkg/ebl_pkg.sv
../../../rtl/if/ebl_func_if.sv
../../../rtl/if/ebl_cpl_lane_if.sv
../../../rtl/if/ebl_rdctx_if.sv
../../../rtl/if/ebl_axi_dma_if.sv
../../../rtl/if/ebl_icpl_if.sv
../../../rtl/if/ebl_err_ev_if.sv
../../../rtl/lib/ebl_ffs2.sv
../../../rtl/lib/ebl_rr_arb.sv
../../../rtl/lib/ebl_sync_fifo.sv
../../../rtl/lib/ebl_ram_1r1w.sv
../../../rtl/lib/ebl_ram_1rw.sv
../../../rtl/cpl_buf/ebl_cpl_buf_check.sv
../../../rtl/cpl_buf/ebl_cpl_buf_align.sv
../../../rtl/cpl_buf/ebl_cpl_buf_tags.sv
../../../rtl/cpl_buf/ebl_cpl_buf_bank.sv
../../../rtl/cpl_buf/ebl_cpl_buf_order.sv
../../../rtl/cpl_buf/ebl_cpl_buf_drain.sv
../../../rtl/cpl_buf/ebl_cpl_buf_icpl.sv
../../../rtl/cpl_buf/ebl_cpl_buf.sv
../../../rtl/cpl_buf/ebl_cpl_buf_chk.sv
+incdir+.
../../../dv/unit/cpl_buf/ebl_cpl_buf_tb.sv
../../../dv/unit/cpl_buf/ebl_cpl_buf_tb_small.sv
