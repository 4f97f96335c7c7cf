-F rtl/ebl_hif.f
-F rtl/ebl_hif_chk.f
+incdir+dv/model
+incdir+dv/tests
dv/model/ebl_ref_pkg.sv
dv/tb/ebl_tb_pkg.sv
dv/tb/ebl_ctl_bfm.sv
dv/tb/ebl_rc_bfm.sv
dv/tb/ebl_dma_bfm.sv
dv/tb/ebl_mmio_slave_bfm.sv
dv/tb/ebl_irq_bfm.sv
dv/tb/ebl_drv_bfm.sv
dv/tb/ebl_port_trace.sv
dv/tb/tb_top.sv
