# The Bezout run proof of bezout.sby (task run8) at W = 12, with the same
# harness, run invariants and cut of m and n. It stops after 40 minutes, and
# a time-out fails it.
[options]
mode prove
depth 1
timeout 2400

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SLX_FV_AFTER -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -D SLX_FV_MN=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_loop.sv --top slx_fv_loop -G W=12
prep -top slx_fv_loop
flatten
cutpoint w:*gen_bezout?2?.u_var.sum_q w:*gen_bezout?2?.u_var.carry_q w:*gen_bezout?3?.u_var.sum_q w:*gen_bezout?3?.u_var.carry_q
opt_clean
async2sync

[files]
../rtl/common/slx_assert.svh
../rtl/pkg/slx_pkg.sv
../rtl/core/slx_core_pkg.sv
../rtl/core/slx_csa.sv
../rtl/core/slx_red_bezout.sv
../rtl/core/slx_red.sv
../rtl/core/slx_ctl.sv
slx_fv_red_props.sv
slx_fv_ctl_props.sv
slx_fv_red_bind.sv
slx_fv_loop.sv
