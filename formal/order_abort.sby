# AbortEnds on the order_ring harness, unbounded, by k-induction. The error
# path and the completion writer answer within 2 cycles, as in order_ring.
# Task read2 keeps the read DMA of order_ring, which takes a request and
# returns each beat within 2 cycles. Task read1 takes every request at once
# and returns one beat in every cycle while a request is open
# (ReadLatency = 1), a memory that the specification allows, which keeps the
# bound and the depth short. The invariants under SLX_FV_INVARIANTS count
# every reserved slot without a record once, so the induction step starts
# only from states in which each open slot is still on its way to a record.
# The descriptor checks are a cut point, so any descriptor may be valid or
# not. PopInOrder and PopReserved are left to order_ring.
# Bound: at most four descriptors sit in the read path and the fetch buffer,
# so 16 beats can still be due at the abort. With read1 the last comes 15
# cycles after the abort request, with read2 31 cycles after it. That
# descriptor spends a cycle in the intake register and one in the buffer.
# Two older entries of the other context, held for a busy core, can turn to
# the error path when that context aborts and go first, 2 cycles each. Then
# the entry itself takes 2 cycles on the error path, its record 2 more, and
# the tail moves a cycle later. ABORTING lasts at most 26 cycles with read1
# and 42 with read2, and the bounds are 27 and 43. With a bound of 26 the
# read1 induction step fails on exactly this sequence.
# Depth: any failing step longer than the bound holds the start of the
# abort, so depths 29 and 45 cover the longest abort from any such state.
[tasks]
read1
read2

[options]
mode prove
read1: depth 29
read2: depth 45

[engines]
smtbmc yices

[script]
read1: read_slang -D FORMAL -D SLX_FV_INVARIANTS -D SLX_FV_ABORT_CYCLES=27 -I . slx_pkg.sv slx_axi_pkg.sv slx_fifo.sv slx_rr_onehot.sv slx_ring_check.sv slx_ring_fetched.sv slx_ring.sv slx_fv_order_ring_props.sv slx_fv_order_ring_bind.sv slx_fv_order_ring.sv --top slx_fv_order_ring -G ReadLatency=1
read2: read_slang -D FORMAL -D SLX_FV_INVARIANTS -D SLX_FV_ABORT_CYCLES=43 -I . slx_pkg.sv slx_axi_pkg.sv slx_fifo.sv slx_rr_onehot.sv slx_ring_check.sv slx_ring_fetched.sv slx_ring.sv slx_fv_order_ring_props.sv slx_fv_order_ring_bind.sv slx_fv_order_ring.sv --top slx_fv_order_ring
prep -top slx_fv_order_ring
flatten
cutpoint w:*u_check.status_o
chformal -assert -remove c:*PopInOrder* c:*PopReserved* %u
opt_clean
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
