# Termination within the constant-time bound at W = 8: after N_ct(8) = 14
# run cycles a or b is zero, and no run cycle before the zero is a hold
# (Terminated, NoHoldBeforeZero). slx_red and slx_ctl run from the INIT load
# of free a0 and b0 (a0 nonzero, b0 odd, within 8 bits). The Bezout
# registers are cut points, because a and b and the selects that move them
# never depend on u, y, m or n.
# Bounded, depth 20: 3 setup cycles, and the 14th run cycle falls at step 18.
# The input space is split into eight tasks by a0[1:0] and b0[1].
[tasks]
case0
case1
case2
case3
case4
case5
case6
case7

[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
case0: read_slang -D FORMAL -D SLX_FV_CASE=0 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_STEP=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_loop.sv --top slx_fv_loop -G W=8
case1: read_slang -D FORMAL -D SLX_FV_CASE=1 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_STEP=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_loop.sv --top slx_fv_loop -G W=8
case2: read_slang -D FORMAL -D SLX_FV_CASE=2 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_STEP=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_loop.sv --top slx_fv_loop -G W=8
case3: read_slang -D FORMAL -D SLX_FV_CASE=3 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_STEP=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_loop.sv --top slx_fv_loop -G W=8
case4: read_slang -D FORMAL -D SLX_FV_CASE=4 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_STEP=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_loop.sv --top slx_fv_loop -G W=8
case5: read_slang -D FORMAL -D SLX_FV_CASE=5 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_STEP=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_loop.sv --top slx_fv_loop -G W=8
case6: read_slang -D FORMAL -D SLX_FV_CASE=6 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_STEP=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_loop.sv --top slx_fv_loop -G W=8
case7: read_slang -D FORMAL -D SLX_FV_CASE=7 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_STEP=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_loop.sv --top slx_fv_loop -G W=8
prep -top slx_fv_loop
flatten
cutpoint w:*u_var.sum_q w:*u_var.carry_q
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
