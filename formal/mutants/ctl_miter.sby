[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SLX_NO_ASSERT -I . slx_pkg.sv slx_core_pkg.sv slx_ctl.sv slx_ctl_mutant.sv slx_fv_ctl_miter.sv --top slx_fv_ctl_miter -G W=8
prep -top slx_fv_ctl_miter
async2sync

[files]
../../rtl/common/slx_assert.svh
../../rtl/pkg/slx_pkg.sv
../../rtl/core/slx_core_pkg.sv
../../rtl/core/slx_ctl.sv
slx_ctl_mutant.sv
slx_fv_ctl_miter.sv
