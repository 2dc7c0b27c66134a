# Bezout identities u*a0 + m*b0 = a and y*a0 + n*b0 = b of slx_red.
# They hold by induction over a run: the INIT load gives the start state
# (a0, b0, 1, 0, 0, 1), and every run cycle applies one update rule of the
# algorithm note exactly, which adds k*b0*a0 - k*a0*b0 = 0 to u*a0 + m*b0 and
# divides both sides by the same power of two.
# step tasks: slx_red alone at W = 8 from a free state within the bounds of
#   the algorithm note (b0 odd, triples loaded, carries normalized). A load
#   must give the start state (Start), and any select that applies an update
#   rule with exact divisions must give that rule's values (Step), again
#   within the bounds and normalized. Split by groups of update lines. The
#   check is one step after a free state, so depth 2 covers every state.
# run8: slx_red and slx_ctl at W = 8 after the INIT load of free a0 and b0
#   (a0 nonzero, b0 odd). Every select the control issues is an update rule
#   with exact divisions of a, b, u and y, consistent on both sides, the state
#   takes that rule's values, and a, b, u and y stay within the bounds and
#   normalized. Unbounded, by 1-induction with the run invariants of
#   slx_fv_loop. m and n are cut, because no select depends on them.
# hold8: once slx_ctl has seen the zero, only holds follow and every value
#   stays. Unbounded, by 2-induction.
[tasks]
load
shift1
shift2
shift3
sum
diff
run8
hold8

[options]
load: mode bmc
shift1: mode bmc
shift2: mode bmc
shift3: mode bmc
sum: mode bmc
diff: mode bmc
load: depth 2
shift1: depth 2
shift2: depth 2
shift3: depth 2
sum: depth 2
diff: depth 2
run8: mode prove
run8: depth 1
hold8: mode prove
hold8: depth 2

[engines]
load: abc bmc3
shift1: abc bmc3
shift2: abc bmc3
shift3: abc bmc3
sum: abc bmc3
diff: abc bmc3
run8: smtbmc bitwuzla
hold8: smtbmc yices

[script]
load: read_slang -D FORMAL -D SLX_FV_LINES=0 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_step.sv --top slx_fv_step -G W=8
shift1: read_slang -D FORMAL -D SLX_FV_LINES=1 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_step.sv --top slx_fv_step -G W=8
shift2: read_slang -D FORMAL -D SLX_FV_LINES=2 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_step.sv --top slx_fv_step -G W=8
shift3: read_slang -D FORMAL -D SLX_FV_LINES=3 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_step.sv --top slx_fv_step -G W=8
sum: read_slang -D FORMAL -D SLX_FV_LINES=4 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_step.sv --top slx_fv_step -G W=8
diff: read_slang -D FORMAL -D SLX_FV_LINES=5 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_step.sv --top slx_fv_step -G W=8
run8: read_slang -D FORMAL -D SLX_FV_AFTER -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -D SLX_FV_MN=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_loop.sv --top slx_fv_loop -G W=8
hold8: read_slang -D FORMAL -D SLX_FV_AFTER -D SLX_FV_STEP=1'b0 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_loop.sv --top slx_fv_loop -G W=8
load: prep -top slx_fv_step
shift1: prep -top slx_fv_step
shift2: prep -top slx_fv_step
shift3: prep -top slx_fv_step
sum: prep -top slx_fv_step
diff: prep -top slx_fv_step
run8: prep -top slx_fv_loop
hold8: prep -top slx_fv_loop
flatten
run8: cutpoint w:*gen_bezout?2?.u_var.sum_q w:*gen_bezout?2?.u_var.carry_q w:*gen_bezout?3?.u_var.sum_q w:*gen_bezout?3?.u_var.carry_q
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
slx_fv_step.sv
slx_fv_loop.sv
