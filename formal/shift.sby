# Carry-save shift by 1, 2 and 3 of the a and b pairs against plain arithmetic.
# Complete for every start pair: the state is free in step 0 and the check is
# one step later, so a depth of 2 covers all inputs.
[tasks]
w8
w12
w16

[options]
mode bmc
depth 2

[engines]
smtbmc yices

[script]
w8: read_slang -D FORMAL -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_fv_shift.sv --top slx_fv_shift -G W=8
w12: read_slang -D FORMAL -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_fv_shift.sv --top slx_fv_shift -G W=12
w16: read_slang -D FORMAL -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_fv_shift.sv --top slx_fv_shift -G W=16
prep -top slx_fv_shift
async2sync

[files]
../rtl/common/slx_assert.svh
../rtl/pkg/slx_pkg.sv
../rtl/core/slx_core_pkg.sv
../rtl/core/slx_csa.sv
../rtl/core/slx_red_bezout.sv
../rtl/core/slx_red.sv
slx_fv_shift.sv
