+incdir+../model
+incdir+../tests
../model/ebl_ref_pkg.sv
ebl_tb_pkg.sv
ebl_ctl_bfm.sv
ebl_rc_bfm.sv
ebl_dma_bfm.sv
ebl_mmio_slave_bfm.sv
ebl_irq_bfm.sv
ebl_drv_bfm.sv
ebl_port_trace.sv
tb_top.sv
