# Constant-time cycle count at W = 8: two slx_core copies take the same job
# (shared opcode and declared width 1..8, constant-time mode, same stage
# latency of 1 to 4 cycles) on free operands, powers and swaps, and their
# takes, results and releases fall in the same cycles. Task
# valid has operands that pass staging. Task errors also lets either copy's
# staging report ZERO_OPERAND or RANGE_ERROR. The checker verdicts (Bezout,
# inverse and result port) are cut points that pass, as they do without an
# upset. The zero flags of slx_red are cut points constrained only by the
# termination proof's result (zero seen by the check after the run), and the
# CPA's sign and unit flags are free in each copy. The upset flags of slx_ctl
# are cut and held clear, which ctl_upset proves for every input sequence, so
# no trace is lost. The debug request is tied
# idle. That is what the core sees while debug is not permitted, because
# slx_regs refuses debug writes then and clears a halt or step one cycle
# after the permission drops.
# The proof thus covers control timing for any data and leaves the arithmetic
# to the Bezout and termination proofs.
# Bounded, depth 104. JobInDepth asserts that the first result has come by
# step 102 for every input, so the depth spans a whole job, from reset
# through the stage sweep, take, load, 14 updates, passes and check.
[tasks]
valid
errors

[options]
mode bmc
depth 104

[engines]
abc bmc3

[script]
valid: read_slang -D FORMAL -D SLX_NO_ASSERT -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_bound_check.sv slx_red.sv slx_ctl.sv slx_fifo.sv slx_cpa_lane.sv slx_cpa.sv slx_chk.sv slx_dbg.sv slx_seq_decode.sv slx_seq.sv slx_core.sv slx_fv_ct.sv --top slx_fv_ct -G W=8
errors: read_slang -D FORMAL -D SLX_NO_ASSERT -D SLX_FV_CT_ERRORS -I . slx_pkg.sv slx_core_pkg.sv slx_csa.sv slx_red_bezout.sv slx_bound_check.sv slx_red.sv slx_ctl.sv slx_fifo.sv slx_cpa_lane.sv slx_cpa.sv slx_chk.sv slx_dbg.sv slx_seq_decode.sv slx_seq.sv slx_core.sv slx_fv_ct.sv --top slx_fv_ct -G W=8
prep -top slx_fv_ct
flatten
cutpoint w:*u_chk.ok_q w:*u_chk.inverse_ok_q w:*u_chk.port_ok_q w:*u_red.zero_q w:*u_core.cpa_sign_a w:*u_core.cpa_sign_b w:*u_core.cpa_unit w:*u_ctl.upset_q
opt_clean
async2sync

[files]
../rtl/common/slx_assert.svh
../rtl/common/slx_fifo.sv
../rtl/pkg/slx_pkg.sv
../rtl/core/slx_core_pkg.sv
../rtl/core/slx_csa.sv
../rtl/core/slx_red_bezout.sv
../rtl/core/slx_bound_check.sv
../rtl/core/slx_red.sv
../rtl/core/slx_ctl.sv
../rtl/core/slx_cpa_lane.sv
../rtl/core/slx_cpa.sv
../rtl/core/slx_chk.sv
../rtl/core/slx_dbg.sv
../rtl/core/slx_seq_decode.sv
../rtl/core/slx_seq.sv
../rtl/core/slx_core.sv
slx_fv_ct.sv
