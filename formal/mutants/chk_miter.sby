[options]
mode prove
depth 1
timeout 900

[engines]
abc lcorr; scorr; pdr

[script]
read_slang -D FORMAL -D SLX_NO_ASSERT -I . slx_pkg.sv slx_core_pkg.sv slx_chk.sv slx_chk_mutant.sv slx_fv_chk_miter.sv --top slx_fv_chk_miter -G W=64
prep -top slx_fv_chk_miter
# Registers without a reset start at zero. The first cycle clears them, so
# their power-up values never reach an output, and equal starts let lcorr and
# scorr merge the registers that the two copies share.
setundef -zero -init t:*dff*
async2sync

[files]
../../rtl/common/slx_assert.svh
../../rtl/pkg/slx_pkg.sv
../../rtl/core/slx_core_pkg.sv
../../rtl/core/slx_chk.sv
slx_chk_mutant.sv
slx_fv_chk_miter.sv
