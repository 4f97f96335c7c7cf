+incdir+.
../../../rtl/pkg/ebl_pkg.sv
../../../rtl/if/ebl_axi_mmio_if.sv
../../../rtl/if/ebl_err_ev_if.sv
../../../rtl/if/ebl_func_if.sv
../../../rtl/if/ebl_hreq_if.sv
../../../rtl/if/ebl_reg_if.sv
../../../rtl/if/ebl_tx_cpl_if.sv
../../../rtl/lib/ebl_ffs2.sv
../../../rtl/lib/ebl_rr_arb.sv
../../../rtl/lib/ebl_sync_fifo.sv
../../../rtl/lib/ebl_fill_slots.sv
../../../rtl/lib/ebl_ram_1rw.sv
../../../rtl/lib/ebl_ram_1r1w.sv
../../../rtl/mmio/ebl_mmio_lists.sv
../../../rtl/mmio/ebl_mmio_queue.sv
../../../rtl/mmio/ebl_mmio_regbus.sv
../../../rtl/mmio/ebl_mmio_reg.sv
../../../rtl/mmio/ebl_mmio_win.sv
../../../rtl/mmio/ebl_mmio_cpl.sv
../../../rtl/mmio/ebl_mmio_db.sv
../../../rtl/mmio/ebl_mmio_axi.sv
../../../rtl/mmio/ebl_mmio.sv
../../../rtl/lib/ebl_reg_bus_chk.sv
../../../rtl/mmio/ebl_mmio_chk.sv
../../../rtl/mmio/ebl_mmio_win_chk.sv
../../../rtl/mmio/ebl_mmio_axi_chk.sv
../../../dv/unit/mmio/ebl_mmio_tb.sv
../../../dv/unit/mmio/ebl_reg_unit_model.sv
../../../dv/unit/mmio/ebl_mmio_reg_tb.sv
../../../dv/unit/mmio/ebl_mmio_race_tb.sv
