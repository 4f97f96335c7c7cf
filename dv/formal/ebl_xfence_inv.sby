# ============================================================================
# ebl_xfence_inv.sby : the fence waits for a trusted idle flag
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 7
cover: mode cover
cover: depth 16
timeout 1200

[engines]
smtbmc boolector

[script]
read_slang ebl_pkg.sv ebl_inv_if.sv ebl_fence_if.sv ebl_ffs2.sv ebl_rr_arb.sv ebl_inval_exec.sv ebl_xfence_inv_formal.sv --top ebl_xfence_inv_formal
prep -top ebl_xfence_inv_formal

[files]
../../rtl/pkg/ebl_pkg.sv
../../rtl/if/ebl_inv_if.sv
../../rtl/if/ebl_fence_if.sv
../../rtl/lib/ebl_ffs2.sv
../../rtl/lib/ebl_rr_arb.sv
../../rtl/inval/ebl_inval_exec.sv
ebl_xfence_inv_formal.sv
