../../../rtl/lib/ebl_ffs2.sv
../../../rtl/lib/ebl_rr_arb.sv
../../../rtl/lib/ebl_sync_fifo.sv
../../../rtl/lib/ebl_ram_1rw.sv
../../../rtl/lib/ebl_ram_1r1w.sv
../../../rtl/lib/macros/fakeram7_256x256.sv
../../../rtl/lib/macros/fakeram7_64x256.sv
../../../rtl/lib/macros/fakeregfile_128x64.sv
../../../rtl/lib/macros/fakeregfile_64x64.sv
ebl_lib_tb.sv
