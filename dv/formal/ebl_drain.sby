# ============================================================================
# ebl_drain.sby : drain frees every block of a chunk once
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang ebl_pkg.sv ebl_ram_1r1w.sv ebl_sync_fifo.sv ebl_cpl_buf_drain.sv ebl_drain_formal.sv --top ebl_drain_formal
prep -top ebl_drain_formal

[files]
../../rtl/pkg/ebl_pkg.sv
../../rtl/lib/ebl_ram_1r1w.sv
../../rtl/lib/ebl_sync_fifo.sv
../../rtl/cpl_buf/ebl_cpl_buf_drain.sv
ebl_drain_formal.sv
ebl_drain_invariants.svh
