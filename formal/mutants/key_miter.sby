[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SLX_NO_ASSERT -I . slx_pkg.sv slx_fifo.sv slx_rr_pick.sv slx_key.sv slx_key_mutant.sv slx_fv_key_miter.sv --top slx_fv_key_miter -G NUM_CORES=2 -G NUM_CTX=2
prep -top slx_fv_key_miter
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
../../rtl/common/slx_fifo.sv
../../rtl/common/slx_rr_pick.sv
../../rtl/top/slx_key.sv
slx_key_mutant.sv
slx_fv_key_miter.sv
