../../../rtl/pkg/ebl_pkg.sv
../../../rtl/if/ebl_func_if.sv
../../../rtl/if/ebl_xlate_if.sv
../../../rtl/if/ebl_walk_if.sv
../../../rtl/if/ebl_inv_if.sv
../../../rtl/lib/ebl_ffs2.sv
../../../rtl/lib/ebl_rr_arb.sv
../../../rtl/tlb/ebl_tlb_plru.sv
../../../rtl/tlb/ebl_tlb_array.sv
../../../rtl/tlb/ebl_tlb_miss.sv
../../../rtl/tlb/ebl_tlb.sv
../../../rtl/tlb/ebl_tlb_chk.sv
../../../dv/unit/tlb/ebl_tlb_ref_pkg.sv
../../../dv/unit/tlb/ebl_tlb_walk_bfm.sv
+incdir+.
../../../dv/unit/tlb/ebl_tlb_tb.sv
