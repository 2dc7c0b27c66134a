# Submission rings alone, two contexts, rings of two slots, two credits per
# context and one core. Software, the read DMA, the core, the error path and
# the completion writer are free inputs under their handshake rules, and each
# answers within 2 cycles. Descriptors must leave the fetch buffer in
# sequence order per context, each on a reserved slot without a record, and
# an abort must end within 40 cycles. Bounded, depth 24, which is too short
# for an abort to reach the 40-cycle bound.
[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SLX_FV_ABORT_CYCLES=40 -I . slx_pkg.sv slx_axi_pkg.sv slx_fifo.sv slx_rr_onehot.sv slx_ring_check.sv slx_ring.sv slx_fv_order_ring_props.sv slx_fv_order_ring_bind.sv slx_fv_order_ring.sv --top slx_fv_order_ring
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
