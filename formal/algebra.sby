# Exact division of m and n: when an update rule divides a and u + k*b0
# exactly, it also divides m - k*a0 exactly, because u*a0 + m*b0 = a and b0
# is odd (and the same for sums and differences, and for b, y and n). Only
# the low three bits take part, so this covers every W. The check is
# combinational and complete at depth 1.
[options]
mode bmc
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL slx_fv_algebra.sv --top slx_fv_algebra
prep -top slx_fv_algebra

[files]
slx_fv_algebra.sv
