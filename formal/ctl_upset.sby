# The op register of slx_ctl stays one-hot and delta keeps its parity, so the
# upset flag stays clear from reset on every input sequence, reset and clear
# included. The constant-time proof takes the flag as clear from this proof.
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SLX_NO_ASSERT -I . slx_pkg.sv slx_core_pkg.sv slx_ctl.sv slx_fv_ctl_upset.sv --top slx_fv_ctl_upset -G W=8
prep -top slx_fv_ctl_upset
async2sync

[files]
../rtl/common/slx_assert.svh
../rtl/pkg/slx_pkg.sv
../rtl/core/slx_core_pkg.sv
../rtl/core/slx_ctl.sv
slx_fv_ctl_upset.sv
