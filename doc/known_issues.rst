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
- The interrupt timing of the interface specification (1 to 16 cycles from
  an event to ``irq_o``) is a proposal that ``irq`` and ``reorder`` check. The
  outcome of an IRQ_STATUS write that clears a bit in the cycle an event sets
  it again is not specified, and no test makes the two meet.
- ``reorder`` shows that records wait for an older job on the other core, but
  which core takes which job is not observed at the ports, and the test only
  counts short results written before the long job's record.
- ``duplicates`` still lists same-shape runs in port lists, instance
  connections and testbench signal declarations. They were left as they are.
