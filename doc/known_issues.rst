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
  packet per request), the zeroization of the staging and result slots and
  design review rows 3, 6 (secret part), 11, 12 and 14 are untested. The
  core's own zeroization is built and runs in the core tests with secret
  job tokens.
- Debug halt, step and state readout are not built. The debug window answers
  SLVERR unless debug is permitted and otherwise reads zero. The permission
  does not yet include the "no secret job on the selected core" term. Design
  review row 7 is untested.
- The cover points of the test plan are not written as covergroups.

Upset campaign misses
---------------------

``make faults`` (1,000 uniform points plus 225 named points, seed 1) meets
the 99% target at both widths since the residues are also folded at the
core's result write port:

=========  =====================  ====================
W          Uniform points         Named points
=========  =====================  ====================
64         100.00% (339 of 339)   92.05% (162 of 176)
1,024      99.84% (632 of 633)    87.43% (153 of 175)
=========  =====================  ====================

Every miss that is left is an upset of delta or of the zero flag of
``slx_red``, which gives a different iteration count or a different but
valid Bezout pair, as the architecture expected:

- W = 64: 13 named points on ``ctl.delta_q`` and one on ``red.zero_q``. No
  uniform point is missed.
- W = 1,024: one uniform point (``ctl.delta_q`` bit 4 during ITER of a
  constant-time XGCD, iteration count only) and 22 named points on
  ``ctl.delta_q``.

The campaign covers the core's flops only. The result RAM of ``slx_cpl`` and
its read path to the AXI write data and the key port come after the port
fold and are not covered by the residue check.

Failing checks
--------------

- ``check:mutants``: the two waivers allowed are used on m04 and m16
  (reasons in the table), and two rows still fail.

  - m22 (``slx_chk``, default of the resolver valid) loads zeros into the
    resolver in the idle and final states, where the next value is written
    before it is read. ``make mutant-proofs`` runs a miter of ``slx_chk``
    against the mutated copy, both cleared in the first cycle as the core's
    sweep does, with invariants that tie the two copies' resolver registers
    together in the states that read them. The base case passes, but the
    induction step did not finish (boolector at depth 1 and bitwuzla at
    depth 3 were each stopped after ten minutes), so the row is not waived.
  - m16 (``slx_stage``) no longer finds its line, because the staging read
    enables are now built per slot over two lines. The row fails as
    ``line-gone``. Whether it leaves the table or is redrawn is open.

  These checks kill the other former survivors:

  - m01 by the case of ``unit_red_loop`` that reads a and b out in the cycle
    that first shows a zero and then iterates again;
  - m30 by the check of ``unit_red_loop`` on the zero flags in the first
    cycle after reset;
  - m20 by the check of the CPA lane flags after every reset in the core
    testbench (``core_corners_W16_plain``).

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
At W = 1,024 (hierarchical ``slx_core``, 604,000 cells) the iteration path
takes 1,195 ps (slack +485 ps) and the ``slx_ctl`` control path 1,186 ps
(slack +467 ps). These misses remain:

- ``slx_core`` alone fails by 126 ps from its input ``word_valid_i`` to the
  checker residue registers (427 endpoints), with the input given 30% of the
  period. Inside ``slx_top`` the word comes from a staging flop, and the flat
  ``slx_top`` run at W = 128 does not show this path.
- ``slx_top`` at W = 128 with one core failed by 63.7 ps from
  ``m_axi_awready_i`` to the page register of the DMA burst splitter (4
  endpoints). The splitter now steps the page in registers ahead of time, so
  the ready input only drives a select. The DMA write engine alone shows no
  failing endpoint with it, but the whole ``slx_top`` has not been
  resynthesized since.
- Synthesis merged the per-slice copies of the select registers into one flop
  per line, so one select net drove 292 loads (866 ps, slack still +215 ps).
  The copies now sit in their own process marked keep and survive synthesis,
  which has not been timed again at W = 1,024.
- The W = 1,024 run was made on the RTL before the late-select rewrite, which
  kept the logic. It has not been repeated.

``make pnr`` has not been run. ``slx_top`` at W = 128 with one core
synthesizes to about 203,000 cells, five times the size at which the flow is
to be run unit by unit, and the reorder RAM of ``slx_cpl`` (4,128 bits)
exceeds the flow's 4,096-bit memory limit, so the RAM wrapper has to map it to
a macro or split it first. The gate-level test from X in Icarus has not been
run.

Weaknesses and open points
--------------------------

- The job parity turns every upset of the held job token into FAULT, also in
  fields that are no longer read, so some jobs that would have completed
  correctly end as FAULT.
- An aborted secret job is handed over ``Z_core`` cycles after the core
  stops it (up to 8 + 66 cycles at W = 2,048), because the zeroization comes
  first.
- The port fold adds a path from the address register of the CPA through the
  weight rotation to the port residue registers. ``make synth`` has not been
  rerun since, so its timing at 575 MHz is not measured.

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
