../../../rtl/pkg/ebl_pkg.sv
../../../rtl/if/ebl_ctl_rx_if.sv
../../../rtl/if/ebl_func_if.sv
../../../rtl/if/ebl_hreq_if.sv
../../../rtl/if/ebl_cpl_lane_if.sv
../../../rtl/if/ebl_err_ev_if.sv
../../../rtl/if/ebl_reg_if.sv
../../../rtl/lib/ebl_ffs2.sv
../../../rtl/lib/ebl_rr_arb.sv
../../../rtl/lib/ebl_sync_fifo.sv
../../../rtl/rx_parser/ebl_rx_hdr_check.sv
../../../rtl/rx_parser/ebl_rx_pair_queue.sv
../../../rtl/rx_parser/ebl_rx_parser.sv
../../../rtl/rx_parser/ebl_rx_parser_chk.sv
../../../rtl/lib/ebl_ram_1r1w.sv
../../../rtl/err_log/ebl_err_log.sv
../../../rtl/err_log/ebl_err_log_chk.sv
../../../dv/unit/rx_parser/ebl_tlp_vec_pkg.sv
+incdir+.
../../../dv/unit/rx_parser/ebl_rx_parser_tb.sv
