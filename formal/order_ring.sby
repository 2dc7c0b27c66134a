# Submission rings alone, two contexts, rings of two slots, two credits per
# context and one core. Software, the read DMA, the core, the error path and
# the completion writer are free inputs under their handshake rules, and each
# answers within 2 cycles. Descriptors must leave the fetch buffer in
# sequence order per context, each on a reserved slot without a record.
# Bounded, depth 24.
#
# The abort bound of 36 cycles is worked out from the RTL for these partners
# with the core also ready again within 2 cycles when no job is offered
# (SLX_FV_CORE_READY). The longest abort then has both jobs of the aborted
# context behind two of the other context, with 15 descriptor beats still to
# come at one every other cycle, and stays in ABORTING for at most 35 cycles.
# Without that rule a busy core holds the buffer head, and no bound holds. An
# abort cannot last 36 cycles within 24 steps, so AbortEnds is not shown here.
[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SLX_FV_ABORT_CYCLES=36 -I . slx_pkg.sv slx_axi_pkg.sv slx_fifo.sv slx_rr_onehot.sv slx_ring_check.sv slx_ring.sv slx_fv_order_ring_props.sv slx_fv_order_ring_bind.sv slx_fv_order_ring.sv --top slx_fv_order_ring
prep -top slx_fv_order_ring
async2sync

[files]
../rtl/common/slx_assert.svh
../rtl/pkg/slx_pkg.sv
../rtl/pkg/slx_axi_pkg.sv
../rtl/common/slx_fifo.sv
../rtl/common/slx_rr_onehot.sv
../rtl/top/slx_ring_check.sv
../rtl/top/slx_ring.sv
slx_fv_order_ring_props.sv
slx_fv_order_ring_bind.sv
slx_fv_order_ring.sv
