Known issues
============

This is the one list of features not yet built, targets not met or not yet
measured, weaknesses found and tests that fail. A failing check is named here
as ``check:NAME``, and the test summary reports it without failing the run.

Features not built
------------------

- The cover points of the test plan are not written as covergroups, and
  ``make coverage`` is not part of ``make ci``.

Upset campaign misses
---------------------

``make faults`` (1,000 uniform points plus 225 named points, seed 1) meets
the 99% target at both widths since the residues are also folded at the
core's result write port:

=========  =====================  ====================
W          Uniform points         Named points
=========  =====================  ====================
64         99.38% (319 of 321)    92.05% (162 of 176)
1,024      100.00% (663 of 663)   87.43% (153 of 175)
=========  =====================  ====================

No miss leaves a wrong result value or status. The misses that are left:

- W = 64, uniform: ``ctl.op_q`` bit 4 during ITER of a constant-time INV
  (iteration count only), and ``seq.result_q.job`` bit 68 in the one cycle
  of SQ_RESULT (``res_addr`` of the token). The token parity is checked only
  before SQ_RESULT, so an upset of the held result token while the handoff
  waits is not reported.
- W = 64, named: 13 points on ``ctl.delta_q`` and one on ``red.zero_q``.
- W = 1,024, named: 22 points on ``ctl.delta_q``. No uniform point is
  missed.

Upsets of delta and of the zero flag give a different iteration count or a
different but valid Bezout pair, as the architecture expected.

The campaign covers the core's flops only. The result RAM of ``slx_cpl`` and
its read path to the AXI write data and the key port come after the port
fold and are not covered by the residue check.

CI run time
-----------

``make ci`` must finish within 60 minutes on two cores. It does not. Run
under ``taskset -c 0,1`` with ``JOBS=2`` on an 8-core machine whose other six
cores ran ``.ci/run`` at the same time, lint, test, elab and the quick proofs
took 38 minutes, and the 39 mutant rows, which took about 20 minutes on six
cores, had not finished after 10 more, so the whole run is expected to take
about 100 minutes. The W = 64 top-level testbench is already built without
optimization, and the wide builds compile their initialization code without
it. A mutant of a core row reruns every core run at its width, and each row
rebuilds its testbench. Moving ``mutants`` out of ``make ci``, or running only
the rows whose files a change touches, would bring the rest under 60
minutes. That is for the issue author to decide.

Failing checks
--------------

- ``check:mutants``: three of the 39 rows survive their tests, and one
  waiver is used, on m04 (reason in the table). Rows m08 (``slx_regs``) and
  m16 (``slx_stage``) left the table because their lines are gone: the halt
  bit is now kept per core, and the staging read enables are built per slot.

  - m01 and m06 (``slx_ctl``, the zero-seen flag set on a command other than
    ITER, and never set) pass ``unit_red_loop``. The case that killed m01
    was written before the zero flag was aligned to updates for the debug
    halt. Since then the lagged zero flag stays high through the holds that
    follow the zero, so the zero-seen flag may be redundant and both faults
    equivalent. This is not proved.
  - m22 (``slx_chk``, default of the resolver valid) loads zeros into the
    resolver in the idle and final states, where the next value is written
    before it is read. ``make mutant-proofs`` runs a miter of ``slx_chk``
    against the mutated copy, both cleared in the first cycle as the core's
    sweep does, with invariants that tie the two copies' resolver registers
    together in the states that read them. The base case passes, but the
    induction step did not finish (boolector at depth 1 and bitwuzla at
    depth 3 were each stopped after ten minutes), so the row is not waived.

  These checks kill former survivors: m30 by the check of ``unit_red_loop``
  on the zero flags in the first cycle after reset, and m20 by the check of
  the CPA lane flags after every reset in the core testbench
  (``core_corners_W16_plain``).

Proofs not closed
-----------------

``make formal`` runs nine proof files, listed with their depths and times in
the test plan. It is not part of ``make ci`` because the constant-time proof
takes about 45 minutes per task and the Bezout run proof about 20
minutes. The shift, zero-detect and algebra proofs and the two bounded
ordering proofs run in ``make ci`` through ``make formal-ci`` (93 s in all on
a loaded machine).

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
- The ordering proofs cover ``slx_cpl_reorder`` and ``slx_ring`` apart, not
  ``slx_ring`` and the whole ``slx_cpl`` together. The result slots, the
  write path and the notice that ``slx_cpl`` returns to the ring are modelled
  by free inputs and are not proved.
- Both ordering proofs are bounded (``order_cpl`` at depth 13, ``order_ring``
  at depth 24). At depth 24 no abort can run past the 40-cycle bound, so
  AbortEnds is not shown by ``order_ring``. With the bound set to 16 cycles
  the same harness fails at step 21, so the true bound lies between 16 and
  40 cycles. A run deep enough for 40 cycles has not been made.
- ``check:formal_order_pdr``: the unbounded abc pdr runs of both harnesses
  timed out undecided after 300 s each. ``make formal`` gives them 30 minutes,
  which has not been run.
- The figures in the test plan were measured before the debug logic reached
  the core. On the RTL with it, shift, zero, algebra, the Bezout run and hold
  tasks and all eight termination cases pass again. The constant-time proof
  and the Bezout step tasks have not been rerun on it.

Timing and layout
-----------------

``make synth`` synthesizes with Yosys and times with OpenSTA at the ASAP7
slow corner against 1,739 ps, before placement (ideal clock, no wire load).
``slx_top`` at W = 128 with one core, on the RTL before the key unit and the
debug window were merged, is 209,972 cells (26,459 flops). It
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
of ``make pnr``, are below. ``slx_key``, ``slx_dma`` and the units of
``slx_core`` were taken on the current RTL, the others on the RTL before the
key unit and the debug window were merged. Every unit is below 40,000
cells, so none is split further.

=============  ===============  ========
Unit           Size             Cells
=============  ===============  ========
``slx_key``    one core         2,546
``slx_dma``    one core         8,370
``slx_regs``   W = 128          12,889
``slx_stage``  W = 128          13,300
``slx_ring``   W = 128          22,270
``slx_cpl``    W = 128          35,418 and three 32 x 46 register files
``slx_dbg``    W = 64           1,476
``slx_ctl``    W = 64           1,763
``slx_seq``    W = 64           6,794
``slx_cpa``    W = 64           15,695
``slx_chk``    W = 64           29,025
``slx_red``    W = 64           36,126
=============  ===============  ========

A unit is laid out with ``scripts/pnr.sh UNIT``, which reads the flow's
reports with ``scripts/pnr_check.py``. The check fails on a missing figure,
an unrouted design, a router DRC violation or a negative setup or hold
slack at either corner. The unit constraints differ from a chip boundary in
three ways:

- Input delays are taken from the clock pin of a flop inside the unit
  (``-reference_pin``), because the partner flop sits on the same clock
  tree. Taken from the clock port, the 20 ps minimum left every input 80 to
  150 ps short of hold once the clock tree was built.
- The unit reset has a minimum input delay of 100 ps, a clock-to-q and four
  buffers of the top-level reset tree. With 20 ps, hold repair put about
  280 ps of buffers on the reset of ``slx_regs``, and its recovery check
  then failed by 5.7 ps.
- Hold is repaired to a margin of 5 ps, and hold repair may add buffers up
  to 60% of the instances (``syn/repair.tcl``). Without the margin,
  ``slx_key`` lost 1.8 ps of hold slack in detailed routing. ``slx_dma``
  needs about 2,000 hold buffers, most of them on inputs that go straight
  into FIFO storage.

These runs completed, each with ``scripts/pnr.sh UNIT`` as the step of
``make pnr`` for the unit.

============  ========  =========  ========  =======  ==========  ======
Unit          Size      Instances  Setup WC  Hold BC  Router DRC  Routed
============  ========  =========  ========  =======  ==========  ======
``slx_key``   one core      6,853     +46.0     +2.3           0  yes
``slx_ctl``   W = 64        5,027     +41.2     +2.7           0  yes
============  ========  =========  ========  =======  ==========  ======

Slacks are in picoseconds, and the instances include the tap, fill and hold
buffer cells. The setup slack at BC (+360.5 and +470.6 ps) and the hold
slack at WC (+43.0 and +33.4 ps) were also positive.

These checks fail or have not run:

- ``check:pnr_slx_dma``: the run was stopped for time in detailed routing,
  at the start of its first repair pass with 1,678 violations open. After
  global routing the setup slack at WC was +190.4 ps and hold held its 5 ps
  margin.
- ``check:pnr_slx_regs``, ``check:pnr_slx_stage``, ``check:pnr_slx_ring``
  and ``check:pnr_slx_cpl`` have not run on these constraints. An earlier
  ``slx_regs`` run, with the reset minimum at 20 ps, was stopped after 80
  minutes of detailed routing with 4,104 violations open.
- ``check:pnr_slx_core``: ``make pnr`` still names ``slx_core``, which at
  W = 64 is 74,156 cells, past the 60,000 cells that fill 18 GB, so it
  cannot be laid out on our machines. Its units are set up in
  ``syn/config.mk`` at W = 64 and are each below 40,000 cells, and
  only ``slx_ctl`` has been laid out. ``check:pnr_slx_dbg``,
  ``check:pnr_slx_seq``, ``check:pnr_slx_cpa``, ``check:pnr_slx_chk`` and
  ``check:pnr_slx_red`` have not run.

``make pnr`` ends with the gate-level run of ``slx_top`` at W = 128 with one
core (``scripts/gate.sh``), on the netlist that ``syn/synth.sh`` writes. From
X, every control output is known through reset, the clearing sweep and the
configuration writes. One XGCD job then passes from two random power-up
states of the flops without reset. It is not run from X, because the
netlist passes on the X of inputs that are not selected. The Bezout
variable y of the core keeps its X through the init select, although both
power-up states give the right result, and the control outputs then turn X
about 50 cycles after the doorbell. Traced back from ``m_axi_awvalid_o``,
that X leads into the core and not to a flop without reset in ``slx_cpl``
or the DMA.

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
- ``make test`` runs the top-level tests with one seed of the random initial
  state (``+verilator+seed+1``). ``smoke`` at W = 64 with one core was also
  run by hand with seeds 1 to 12 and passes. The other tests were not run with
  other seeds. The testbench forces the reset synchronizer high before the
  reset falls, because a flop whose reset net starts low sees no falling edge
  in simulation and kept its random state until the first clock, which failed
  ``smoke`` with seeds 2, 3, 6 and 7.
- The interrupt timing of the interface specification (1 to 16 cycles from
  an event to ``irq_o``) is a proposal that ``irq`` and ``reorder`` check. The
  outcome of an IRQ_STATUS write that clears a bit in the cycle an event sets
  it again is not specified, and no test makes the two meet.
- ``reorder`` shows that records wait for an older job on the other core, but
  which core takes which job is not observed at the ports, and the test only
  counts short results written before the long job's record.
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
