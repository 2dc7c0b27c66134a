# The Bezout proofs of bezout.sby at W = 16, with the same harnesses, run
# invariants and cut of m and n in the run task. Each task stops after 40
# minutes, and a time-out fails it.
[tasks]
load
shift1
shift2
shift3
sum
diff
run
hold

[options]
timeout 2400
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
run: mode prove
run: depth 1
hold: mode prove
hold: depth 2

[engines]
load: abc bmc3
shift1: abc bmc3
shift2: abc bmc3
shift3: abc bmc3
sum: abc bmc3
diff: abc bmc3
run: smtbmc bitwuzla
hold: smtbmc yices

[script]
load: read_slang -D FORMAL -D SLX_FV_LINES=0 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_step.sv --top slx_fv_step -G W=16
shift1: read_slang -D FORMAL -D SLX_FV_LINES=1 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_step.sv --top slx_fv_step -G W=16
shift2: read_slang -D FORMAL -D SLX_FV_LINES=2 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_step.sv --top slx_fv_step -G W=16
shift3: read_slang -D FORMAL -D SLX_FV_LINES=3 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_step.sv --top slx_fv_step -G W=16
sum: read_slang -D FORMAL -D SLX_FV_LINES=4 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_step.sv --top slx_fv_step -G W=16
diff: read_slang -D FORMAL -D SLX_FV_LINES=5 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_step.sv --top slx_fv_step -G W=16
run: read_slang -D FORMAL -D SLX_FV_AFTER -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -D SLX_FV_MN=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_loop.sv --top slx_fv_loop -G W=16
hold: read_slang -D FORMAL -D SLX_FV_AFTER -D SLX_FV_STEP=1'b0 -D SLX_FV_IDENTITY=1'b0 -D SLX_FV_TERMINATION=1'b0 -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_red.sv slx_ctl.sv slx_fv_red_props.sv slx_fv_ctl_props.sv slx_fv_red_bind.sv slx_fv_loop.sv --top slx_fv_loop -G W=16
load: prep -top slx_fv_step
shift1: prep -top slx_fv_step
shift2: prep -top slx_fv_step
shift3: prep -top slx_fv_step
sum: prep -top slx_fv_step
diff: prep -top slx_fv_step
run: prep -top slx_fv_loop
hold: prep -top slx_fv_loop
flatten
run: cutpoint w:*gen_bezout?2?.u_var.sum_q w:*gen_bezout?2?.u_var.carry_q w:*gen_bezout?3?.u_var.sum_q w:*gen_bezout?3?.u_var.carry_q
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
