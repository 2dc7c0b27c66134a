# Completion reorder storage alone, two contexts, two credits per context and
# a completion ring of two slots (sequence numbers modulo 4). Completions
# arrive in any order from a producer model, once each, and the output ready
# is free. Proved: records leave in sequence order per context, never more
# than were taken in, carrying their own payload, and every entry is out
# after 12 quiet cycles with ready held.
[options]
mode bmc
depth 13

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SLX_FV_POST_CYCLES=4 -I . slx_pkg.sv slx_cpl_pkg.sv slx_fifo.sv slx_ram_1r1w.sv slx_rr_pick.sv slx_cpl_reorder.sv slx_fv_order_cpl_props.sv slx_fv_order_cpl_bind.sv slx_fv_order_cpl.sv --top slx_fv_order_cpl
prep -top slx_fv_order_cpl
async2sync

[files]
../rtl/common/slx_assert.svh
../rtl/pkg/slx_pkg.sv
../rtl/pkg/slx_cpl_pkg.sv
../rtl/common/slx_fifo.sv
../rtl/common/slx_ram_1r1w.sv
../rtl/common/slx_rr_pick.sv
../rtl/top/slx_cpl_reorder.sv
slx_fv_order_cpl_props.sv
slx_fv_order_cpl_bind.sv
slx_fv_order_cpl.sv
