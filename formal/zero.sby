# Carry-free zero detect of the a and b pairs: the flag is set exactly when
# s + c = 0 modulo 2^(W+2), and, for a normalized pair within the range bound,
# exactly when the value is zero. The start pair is free and the flag is
# checked one step later, so a depth of 2 covers all inputs.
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
w8: read_slang -D FORMAL -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_fv_zero.sv --top slx_fv_zero -G W=8
w12: read_slang -D FORMAL -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_fv_zero.sv --top slx_fv_zero -G W=12
w16: read_slang -D FORMAL -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_fv_zero.sv --top slx_fv_zero -G W=16
prep -top slx_fv_zero
async2sync

[files]
../rtl/common/slx_assert.svh
../rtl/pkg/slx_pkg.sv
../rtl/core/slx_core_pkg.sv
../rtl/core/slx_csa.sv
../rtl/core/slx_red_bezout.sv
../rtl/core/slx_red.sv
slx_fv_zero.sv
