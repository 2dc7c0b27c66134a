Known issues
============

This is the one list of features not yet built, targets not met or not yet
measured, weaknesses found and tests that fail. A failing check is named here
as ``check:NAME``, and the test summary reports it without failing the run.

Features not built
------------------

- The key unit (``slx_key``) is not built. The key port is present and idle,
  and ``slx_ring`` completes every secret descriptor with KEY_ERROR. The key
  port rules of the interface specification (request IDs, timeout, one result
  packet per request), zeroization after a secret job and design review rows
  3, 6 (secret part), 11, 12 and 14 are untested.
- Debug halt, step and state readout are not built. The debug window answers
  SLVERR unless debug is permitted and otherwise reads zero. The permission
  does not yet include the "no secret job on the selected core" term. Design
  review row 7 is untested.
- ``make coverage`` does not exist, so line, branch and cover-point figures
  are not measured.

Targets missed
--------------

- Single-bit upsets (``make faults``, 1,000 uniform points plus 225 named
  points, seed 1): at W = 64, 98.66% of the result-changing uniform upsets
  are reported (295 of 299), against 99%. At W = 1,024 the figure is 99.84%
  (625 of 626) and meets the target. The remaining misses:

  - Result words that pass the CPA output register, a lane register or the
    word buffer after the checker's fold point are not checked, so an upset
    there leaves the core with DONE and a wrong field.
  - Upsets of delta, and of the control operation register, give a different
    but valid Bezout pair or only a different iteration count and are not
    reported, as the architecture expected.
  - The job parity turns every upset of the held job token into FAULT, also
    in fields that are no longer read, so some jobs that would have completed
    correctly end as FAULT.

Failing checks
--------------

- ``check:mutants``: four of the 31 mutant rows survive their tests, and the
  two waivers allowed are used on m04 and m16 (reasons in the table).

  - m01 (``slx_ctl``, the zero-seen flag set on any command other than ITER)
    passes every core run. No command sequence that the sequencer issues
    seems to tell it apart, but this is not proved.
  - m20 (``slx_cpa_lane``, reset value of an output valid flag) changes only
    one cycle after reset, when the sweep is running. Not proved.
  - m22 (``slx_chk``, default of the resolver valid) loads zeros in states
    where they are never sampled. eqy did not prove it (one partition failed,
    the SAT strategy was stopped after ten minutes).
  - m30 (``slx_red``, reset value of the zero flag) is overwritten on the
    first clock. Not proved at the ``slx_red`` level.

Proofs not closed
-----------------

``make formal`` runs five proof files. It is not part of ``make ci`` because
the Bezout and constant-time proofs take from ten minutes to over an hour
each. The carry-save shift and zero-detect lemmas (W = 8, 12, 16) and the
termination proof (zero within N_ct(8) = 14 updates, bounded at depth 20)
pass on the current RTL.

- The Bezout invariants are proved one update at a time at W = 8: every
  update rule of ``slx_red`` keeps both identities from any state within the
  stated bounds, and the start state holds them (six step tasks, depth 2,
  passing on the current RTL). The whole-run task that
  proves the control always picks an exact update (``bezout`` run8, abc pdr)
  was stopped undecided after 30 minutes, and the exact division of m and n is
  argued from the identity, not proved. W = 16 was not run.
- The constant-time miter (two cores, different operands, equal cycle count,
  depth 100) was not proved. Its first runs failed on a harness assumption,
  and the corrected harness has not been run.
- The ring and completion proofs with two contexts (exactly-once in-order
  completion, abort within a bound) are not written.

Timing and layout
-----------------

``make synth`` synthesizes with Yosys and times with OpenSTA at the ASAP7
slow corner against 1,739 ps, before placement (ideal clock, no wire load).
``slx_top`` at W = 128 with one core is 209,972 cells (26,459 flops). It
meets the clock with 67.1 ps of slack and no failing endpoint. Its worst
path runs from the register-port write address to the context
configuration (1,392 endpoints within 100 ps of it). The DMA burst splitter
page path, which failed by 63.7 ps before the page was stepped ahead of the
ready input, now has 257.4 ps of slack.

The hierarchical ``slx_core`` at W = 1,024 was started again on the current
RTL and stopped, unfinished, after an hour in technology mapping. Its last
figures are still those from before the late-select rewrite: 604,000 cells,
the iteration path at 1,195 ps (slack +485 ps) and the ``slx_ctl`` control
path at 1,186 ps (slack +467 ps). From that run these points remain open:

- ``slx_core`` alone failed by 126 ps from its input ``word_valid_i`` to the
  checker residue registers (427 endpoints), with the input given 30% of the
  period. Inside ``slx_top`` the word comes from a staging flop, and the
  ``slx_top`` run at W = 128 meets the same 427 endpoints with 267.9 ps of
  slack.
- The per-slice copies of the select registers, now kept through synthesis,
  have not been timed at W = 1,024.

The layout flow synthesizes each unit itself. Its cell counts, at the sizes
of ``make pnr``, are:

=============  ===============  ========
Unit           Size             Cells
=============  ===============  ========
``slx_dma``    one core         8,370
``slx_regs``   W = 128          12,889
``slx_stage``  W = 128          13,300
``slx_ring``   W = 128          22,270
``slx_cpl``    W = 128          35,418 and three 32 x 46 register files
``slx_core``   W = 64           74,156
=============  ===============  ========

``make pnr`` runs the units in the order of this table. Each run reads the
flow's reports with ``scripts/pnr_check.py``, which fails on a missing
figure, an unrouted design, a router DRC violation or a negative setup or
hold slack at either corner. These checks fail or have not run:

- ``check:pnr_slx_core``: ``slx_core`` at W = 64 is still 74,156 cells, past
  the 40,000 cells for a unit and past the 60,000 cells that fill 18 GB, so
  it cannot be placed and routed on our machines. W = 64 is the smallest
  build width. The next step is to lay out its own units (``slx_red``,
  ``slx_ctl``, ``slx_cpa``, ``slx_chk``, ``slx_seq``) one at a time.
- ``check:pnr_slx_regs``: the run was stopped in detailed routing, at 80% of
  the first pass with 2,922 open violations, so no final figure exists.
  After global routing the worst setup slack at WC was -5.7 ps (total
  -7.4 ps) on the recovery path from ``rst_ni``, and hold was repaired. The
  flow met hold on ``rst_ni`` (20 ps minimum input delay) with a chain of
  about 280 ps of buffers, which then left the reset tree short of setup
  time with the 522 ps maximum input delay.
- The layout of ``slx_dma``, ``slx_stage``, ``slx_ring`` and ``slx_cpl`` has
  not been run. Only its synthesis step ran, which in ``slx_cpl`` maps the
  reorder RAM to three register-file macros within the memory limit.
- ``check:gate_top_w128``: in Icarus, from X, every control output of the
  synthesized ``slx_top`` is known through reset, STATUS.ready reads 1 about
  20 cycles after reset and the configuration writes answer OKAY. About 50 cycles
  after the doorbell, ``m_axi_awvalid_o`` and then ``m_axi_wvalid_o`` turn X.
  ``m_axi_awvalid_o`` comes from a reset flop in ``slx_dma_wr``, loaded from
  the ``busy_q`` flag of its burst splitter, which takes ``req_valid_i``. So
  an X reaches the write request valid from state that is not reset, in
  ``slx_cpl`` or in the DMA write queue. The source has not been found. The
  netlist simulates at under one cycle per second, so the job has not been
  run to its end.

Weaknesses and open points
--------------------------

- The constant-time bound N_ct(w) = floor(1.75*w) is met exactly by the worst
  case at several small widths (w = 3, 4, 5, 6, 7, 9, 10, 11), so it has no
  margin there. Above w = 12 the worst case comes from a search, which gives
  only a lower bound.
- INV constant-time jobs at W = 1,024 spend up to 151 cycles outside the
  reduction, close to the 160-cycle budget.
- Mutant m10 (default index of the DMA read arbiter) survived ``unit_dma``
  before that arbiter moved into the shared round-robin picker. Its line is
  gone and the row left the table. The default index is read only when no
  request is found, so the fault is believed equivalent, but no proof was run.
- ``duplicates`` still lists same-shape runs in port lists, instance
  connections and testbench signal declarations. They were left as they are.
