# The order_ring harness at depth 50, deep enough for its longest abort.
# That abort has both descriptors of the aborted context behind two of the
# other context, picked two cycles apart from about step 4, with all 16
# beats still to come at one every other cycle. The last beat comes 29
# cycles after the abort, the record path adds 8, and ABORTING lasts 36
# cycles, under the bound of 37. Depth 50 covers it from reset.
[options]
mode bmc
depth 50

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SLX_FV_ABORT_CYCLES=37 -I . slx_pkg.sv slx_axi_pkg.sv slx_fifo.sv slx_rr_onehot.sv slx_ring_check.sv slx_ring_fetched.sv slx_ring.sv slx_fv_order_ring_props.sv slx_fv_order_ring_bind.sv slx_fv_order_ring.sv --top slx_fv_order_ring
prep -top slx_fv_order_ring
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
