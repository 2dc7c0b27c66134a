# Completion reorder storage alone, two contexts, two credits per context and
# a completion ring of two slots (sequence numbers modulo 4). Completions
# arrive in any order from a producer model, once each, and the output ready
# is free. Records must leave in sequence order per context, never more than
# were taken in, each with its own payload, a stored expected entry must be
# read within 4 ready cycles, and every entry must be out after 6 quiet
# cycles with ready held. Task credit4 gives four credits per context and a
# ring of four slots (sequence numbers modulo 8). Only then can an in-order
# entry arrive with one post FIFO place left while a stored entry is ready,
# the case that StoredReadInTurn covers. Bounded, depth 13.
[tasks]
credit2
credit4

[options]
mode bmc
depth 13

[engines]
abc bmc3

[script]
credit2: read_slang -D FORMAL -D SLX_FV_POST_CYCLES=4 -I . slx_pkg.sv slx_axi_pkg.sv slx_cpl_pkg.sv slx_fifo.sv slx_ram_1r1w.sv slx_rr_pick.sv slx_cpl_reorder.sv slx_fv_order_cpl_props.sv slx_fv_order_cpl_bind.sv slx_fv_order_cpl.sv --top slx_fv_order_cpl
credit4: read_slang -D FORMAL -D SLX_FV_POST_CYCLES=4 -I . slx_pkg.sv slx_axi_pkg.sv slx_cpl_pkg.sv slx_fifo.sv slx_ram_1r1w.sv slx_rr_pick.sv slx_cpl_reorder.sv slx_fv_order_cpl_props.sv slx_fv_order_cpl_bind.sv slx_fv_order_cpl.sv --top slx_fv_order_cpl -G CreditJobs=4 -G CqLog2=2
prep -top slx_fv_order_cpl
async2sync

[files]
../rtl/common/slx_assert.svh
../rtl/pkg/slx_pkg.sv
../rtl/pkg/slx_axi_pkg.sv
../rtl/pkg/slx_cpl_pkg.sv
../rtl/common/slx_fifo.sv
../rtl/common/slx_ram_1r1w.sv
../rtl/common/slx_rr_pick.sv
../rtl/top/slx_cpl_reorder.sv
slx_fv_order_cpl_props.sv
slx_fv_order_cpl_bind.sv
slx_fv_order_cpl.sv
