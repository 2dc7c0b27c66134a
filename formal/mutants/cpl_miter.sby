[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SLX_NO_ASSERT -I . slx_pkg.sv slx_axi_pkg.sv slx_cpl_pkg.sv slx_fifo.sv slx_ram_1r1w.sv slx_rr_pick.sv slx_cpl_irq.sv slx_cpl_reorder.sv slx_cpl_token.sv slx_cpl_slots.sv slx_cpl_key.sv slx_cpl_writer.sv slx_cpl.sv slx_cpl_writer_mutant.sv slx_cpl_mutant.sv slx_fv_cpl_miter.sv --top slx_fv_cpl_miter -G W=64 -G NUM_CORES=1 -G NUM_CTX=2
prep -top slx_fv_cpl_miter
# Registers and memories without a reset start at zero in both copies, as in
# the slx_chk miter. The memories are mapped first so that their words are
# registers that setundef reaches.
memory_map
opt_clean
setundef -zero -init t:*dff*
async2sync

[files]
../../rtl/common/slx_assert.svh
../../rtl/pkg/slx_pkg.sv
../../rtl/pkg/slx_axi_pkg.sv
../../rtl/pkg/slx_cpl_pkg.sv
../../rtl/common/slx_fifo.sv
../../rtl/common/slx_ram_1r1w.sv
../../rtl/common/slx_rr_pick.sv
../../rtl/top/slx_cpl_irq.sv
../../rtl/top/slx_cpl_reorder.sv
../../rtl/top/slx_cpl_token.sv
../../rtl/top/slx_cpl_slots.sv
../../rtl/top/slx_cpl_key.sv
../../rtl/top/slx_cpl_writer.sv
../../rtl/top/slx_cpl.sv
slx_cpl_writer_mutant.sv
slx_cpl_mutant.sv
slx_fv_cpl_miter.sv
