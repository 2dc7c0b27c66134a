# Submission rings alone, two contexts, rings of two slots, two credits per
# context and one core that may stay busy for ever. Software, the read DMA,
# the error path and the completion writer are free inputs under their
# handshake rules. The read DMA and the error path answer within 2 cycles,
# and so does the completion writer for a context that is aborting.
# Descriptors must leave the fetch buffer in sequence order per context, each
# on a reserved slot without a record. Bounded, depth 16. AbortEnds is
# removed, because depth 16 cannot reach an abort bound. It is proved in
# order_abort, with a read DMA that answers in one cycle.
[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . slx_pkg.sv slx_axi_pkg.sv slx_fifo.sv slx_rr_onehot.sv slx_ring_check.sv slx_ring_fetched.sv slx_ring.sv slx_fv_order_ring_props.sv slx_fv_order_ring_bind.sv slx_fv_order_ring.sv --top slx_fv_order_ring
prep -top slx_fv_order_ring
chformal -assert -remove c:*AbortEnds*
async2sync

[files]
../rtl/common/slx_assert.svh
../rtl/pkg/slx_pkg.sv
../rtl/pkg/slx_axi_pkg.sv
../rtl/common/slx_fifo.sv
../rtl/common/slx_rr_onehot.sv
../rtl/top/slx_ring_check.sv
../rtl/top/slx_ring_fetched.sv
../rtl/top/slx_ring.sv
slx_fv_order_ring_props.sv
slx_fv_order_ring_bind.sv
slx_fv_order_ring.sv
