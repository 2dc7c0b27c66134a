# slx_key alone with one core and two contexts. The result slots, the key
# manager, staging and the operand side are free inputs. A result word stays
# until it is taken, a packet has one ID and at most four words, and it
# carries an ID in use whose request has been accepted or withdrawn.
# KEY_TIMEOUT is free in every cycle over its whole range. Task prove is
# unbounded by k-induction, and its base case of 16 steps holds a packet of
# four words cut at a deadline of 7 cycles. Task cover reaches a packet sent
# whole, a cut mid-packet and a packet of a withdrawn request.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SLX_NO_ASSERT -I . slx_pkg.sv slx_fifo.sv slx_rr_pick.sv slx_key.sv slx_fv_key_out.sv --top slx_fv_key_out
prep -top slx_fv_key_out
async2sync

[files]
../rtl/common/slx_assert.svh
../rtl/pkg/slx_pkg.sv
../rtl/common/slx_fifo.sv
../rtl/common/slx_rr_pick.sv
../rtl/top/slx_key.sv
slx_fv_key_out.sv
