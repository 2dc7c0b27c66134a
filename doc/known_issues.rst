Known issues
============

This is the one list of features not yet built, targets not met or not yet
measured, weaknesses found and tests that fail. A failing check is named here
as ``check:NAME``, and the test summary reports it without failing the run.

Features not built
------------------

- ``make coverage`` does not exist, so line, branch and cover-point figures
  are not measured.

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

- ``check:top_debug_secret_c1_w64`` (and ``_c2_w64`` with two cores) fails
  because the top-level testbench still ties the key port off. The test's
  secret job sends its key request, which the testbench reports as an
  error, gets no key words and ends with KEY_ERROR after KEY_TIMEOUT, and
  the scoreboard does not expect the secret flag in its record. The debug
  checks of the test pass on the current RTL: no core refuses and no key
  request is sent while every core is halted, and the core that holds the
  job refuses once the cores are released. With a key manager model the
  job is to be served and expected as DONE.

Proofs not closed
-----------------

``make formal`` runs six proof files, listed with their depths and times in
the test plan. It is not part of ``make ci`` because the constant-time proof
takes about 45 minutes per task and the Bezout run proof about 20
minutes. The shift, zero-detect and algebra proofs take under half a minute
each and could join ``make ci``.

- The Bezout identities are not asserted in a proof that closes. They follow
  from the start state, the step tasks, the run proof and the algebra proof by
  a ring-algebra step that no solver checked. Asserting them on every cycle
  did not close: 3-induction with the identities among the run invariants
  (smtbmc yices, W = 8) was stopped undecided after 6 minutes, a bounded run
  of 22 steps with them (abc bmc3, one of eight cases) did not finish its
  sixth step in 3 minutes, and the one-step algebra at W = 8 alone was
  stopped undecided after 4 to 6 minutes (yices and bitwuzla). The products of
  free a0 and b0 make these hard for the solvers.
- The Bezout step, run and hold proofs run at W = 8 only. The run proof at
  W = 12 was stopped undecided after 14 minutes and at W = 16 after 4
  minutes, both on the RTL before core zeroization, to free the machine for
  the other proofs.
- Termination is bounded (depth 20) and only at W = 8. The constant-time
  proof is bounded at depth 104 and only at W = 8, and it takes the
  arithmetic flags from the other proofs rather than from the datapath. It
  does not cover secret jobs (with their zeroization) or a result slot or
  handshake that is not ready.
- The ring and completion proofs with two contexts (exactly-once in-order
  completion, abort within a bound) are not written.
- The figures in the test plan were measured before the debug logic reached
  the core. On the RTL with it, shift, zero, algebra, the Bezout run and hold
  tasks and all eight termination cases pass again. The constant-time proof
  and the Bezout step tasks have not been rerun on it.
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
- The debug halt adds three flops to ``slx_ctl`` (the update-aligned zero
  flag) and a mux level on the path from the zero flag to the next select.
  An upset of these flops in the cycle that the zero is reached changes
  the number of lag updates, which gives a different but valid Bezout pair
  that the checker does not report. The termination and zero-detect proofs
  pass with them (``scripts/formal.sh termination zero``), but ``make
  faults`` and ``make synth`` have not been rerun. The debug readout
  (``slx_dbg``) alone at W = 1,024 synthesizes to 10,346 cells with a worst
  slack of +622 ps before placement (``syn/synth.sh slx_dbg rtl/common.f
  rtl/core.f W=1024``). The load it adds to the state flops inside
  ``slx_core`` has not been timed.
- An operand word that the key manager presents for a request the engine has
  already ended (by timeout, abort or a framing error) can still be waiting
  on ``key_in_valid_i`` when the result packet goes out and the ID returns to
  the free IDs. If the engine then issues a new request with that ID before it
  takes the word, the word is taken as the first word of the new request.
  The interface specification does not say how the engine tells such a
  word apart, and no top test presents one, because the key manager model
  takes no request while such a word is on the stream.
- The zeroization of the staging and result slots after a secret job is not
  observed directly by any top test. The core's own zeroization runs in the
  core tests with secret job tokens.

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
- The top-level tests pass with ``+verilator+seed+1``, as ``make test`` runs
  them, but with seeds 2, 3, 6 and 7 even ``smoke`` fails in the first cycle
  after time zero (the testbench's ready check, or an assertion such as
  ``slx_dma`` ValidsLowAfterReset). The cause has not been found, and the
  random initial state is therefore tried with one seed only.
- ``slx_ring`` checks ``core_halted_i`` when it picks a core. A halt that is
  set in the one cycle between the pick and the staging handshake still
  lets that secret job be staged on the halted core.
- A key word that arrives in the same cycle as its request's handshake is
  dropped, because the request opens at the end of that cycle. The key
  manager must answer from the next cycle on.
- The ID pool is sized for four IDs per core (two staging slots and two
  result slots). A change that lets a core hold more secret jobs at once
  must grow the ID field, which ``slx_key`` checks at elaboration.
- The cycle count of a constant-time secret job includes the key manager's
  answer and the key result stream's backpressure, so it is fixed only for a
  key manager of fixed timing.
- ``duplicates`` still lists same-shape runs in port lists, instance
  connections and testbench signal declarations. They were left as they are.
