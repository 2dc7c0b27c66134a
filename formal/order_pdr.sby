# Unbounded attempts at the order_cpl and order_ring properties with abc pdr,
# on the same harnesses and partner rules. The ring task keeps the read DMA
# of order_ring, so it asserts the abort bound of 43 cycles that task read2
# of order_abort proves. The bound is set in both files and must be changed
# in both.
[tasks]
cpl
ring

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
cpl: read_slang -D FORMAL -D SLX_FV_POST_CYCLES=4 -I . slx_pkg.sv slx_axi_pkg.sv slx_cpl_pkg.sv slx_fifo.sv slx_ram_1r1w.sv slx_rr_pick.sv slx_cpl_reorder.sv slx_fv_order_cpl_props.sv slx_fv_order_cpl_bind.sv slx_fv_order_cpl.sv --top slx_fv_order_cpl
cpl: prep -top slx_fv_order_cpl
ring: read_slang -D FORMAL -D SLX_FV_ABORT_CYCLES=43 -I . slx_pkg.sv slx_axi_pkg.sv slx_fifo.sv slx_rr_onehot.sv slx_ring_check.sv slx_ring_fetched.sv slx_ring.sv slx_fv_order_ring_props.sv slx_fv_order_ring_bind.sv slx_fv_order_ring.sv --top slx_fv_order_ring
ring: prep -top slx_fv_order_ring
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
../rtl/common/slx_rr_onehot.sv
../rtl/top/slx_ring_check.sv
../rtl/top/slx_ring_fetched.sv
../rtl/top/slx_ring.sv
slx_fv_order_cpl_props.sv
slx_fv_order_cpl_bind.sv
slx_fv_order_cpl.sv
slx_fv_order_ring_props.sv
slx_fv_order_ring_bind.sv
slx_fv_order_ring.sv
