Known issues
============

This is the one list of targets not met, checks that fail or have not run,
and weaknesses found in the design and its verification. A failing check is
named here as ``check:NAME``, and the test summary reports it without failing
the run. ``make synth`` and ``make pnr`` fail on it all the same. Every unit
and feature of the requirements is built.

Release status
--------------

Release 1.0 is declared on this RTL. Every unit lays out clean with the
steps of ``make pnr`` on the final RTL and the committed ``syn/config.mk``,
``make synth`` passes, the constant-time proof passes on the final core
RTL, and every feature of the requirements is built. Nothing listed here is known to corrupt a result,
hang the engine or stop one context for another. A key manager that stops
taking result words loses the packets that reach their deadline, which the
interface specification gives as the result timeout.

Layout
------

- ``slx_core`` is laid out unit by unit at W = 64. The paths between its
  units are timed only by ``make synth``.
- The paths between the units of ``slx_top`` are likewise timed only by
  ``make synth``, before placement. Its tightest paths at W = 1,024 run
  from the state of ``slx_seq`` into the residue fold of ``slx_chk``, with
  +66.7 ps under the stock mapping, and from the key word FIFO of
  ``slx_key`` to the key requests of ``slx_stage``, with +68.7 ps under the
  lighter one. The stock mapping gave the first group +39.0 ps on the RTL
  before the last ``slx_regs`` change, with ``slx_seq`` and ``slx_chk``
  unchanged, so the margin is thin.

Run time
--------

- ``make ci`` on the final RTL and tests took 67 minutes (4,043 s) in
  ``.ci/run`` pinned to two cores, past its limit of 60 minutes. An earlier
  run of the same checks less the new register test took 31 minutes on
  another machine. A layout of ``slx_ring`` ran on the other cores during
  the first 18 minutes of the slow run, and the mutant stage alone took
  1,120 s. A second run on the otherwise idle machine, not waited for to
  its end, kept the same pace for its first 32 minutes, so the layout does
  not explain the overrun. The test lists were not cut.

Proofs not closed
-----------------

``make formal`` runs the z3 ring step and the proof files listed in the
test plan. It is not part of ``make ci``, because the constant-time proof
takes up to 50 minutes per task on a loaded machine. ``make formal-ci`` runs the ring step and
the shift, zero-detect, algebra, ``ctl_upset``, bounded ordering and
``key_out`` proofs in ``make ci``.

- No proof asserts the Bezout identities on every cycle directly. They are
  closed by the chain of links in the test plan, at W = 8, 12 and 16 for the
  links that read the RTL and at every W for the start, ring and
  exact-division links of ``ring_step``. The per-line rules of the step
  tasks and the rule table of ``ring_step`` agree by reading, and no tool
  compares them. Asserting the identities on every cycle did not close in
  runs of up to 6 minutes with yices, nor in 10 minutes with bitwuzla at
  W = 8.
- Termination is bounded (depth 20) and only at W = 8. It passed on the
  final RTL in 1,682 s. The constant-time proof is bounded at depth 104 and
  only at W = 8, takes the arithmetic flags from the other proofs, and does
  not cover secret jobs or a result slot or handshake that is not ready.
- The ordering proofs cover ``slx_cpl_reorder`` and ``slx_ring`` apart, not
  ``slx_ring`` and the whole ``slx_cpl`` together. The result slots, the
  write path and the notice that ``slx_cpl`` returns to the ring are free
  inputs there.
- ``order_ring`` (depth 16) is bounded, and ``order_cpl`` (depth 13) is
  bounded in ``make ci`` and unbounded only in the ``cpl`` task of
  ``order_pdr``.
  AbortEnds is proved unbounded by ``order_abort`` (k-induction with helper
  invariants) with 43 cycles on the ``order_ring`` harness and 27 with a
  one-cycle read DMA. Only the 27-cycle bound was shown to fail one cycle
  lower. Its longest abort reachable from reset may be a cycle shorter than
  26, because the induction step may start with all 16 beats due at once.
- ``check:formal_order_pdr``: the ``cpl`` task passes unbounded (every
  ordering property of ``slx_cpl_reorder``, 1,033 s), and the ``ring`` task
  times out undecided at its 30-minute limit with 27 of its 56 assertions
  proved, none of them AbortEnds, PopInOrder or PopReserved. The ring task
  asserts the 43-cycle abort bound that ``read2`` of ``order_abort`` proves
  on the same harness. So ``order_ring`` is unbounded only for AbortEnds.
- The abort bound ``C + k*L`` of the interface specification is worked
  out by reading ``slx_ring``, ``slx_stage``, ``slx_cpl`` and ``slx_dma``.
  It is loose by design and is not proved. The abort tests end far inside
  it (the README gives the lengths and bounds), so its terms are checked
  only for being large enough.
  The cancel of a staged job waits for that job's operand reads, and the
  terms were not worked out again for this wait. The aborts of ``make
  test`` took at most 100 cycles against bounds of 8,722 cycles and more.
- In the top-level builds AbortEnds counts the cycles in which the ring
  holds the context in ABORTING, with ``L`` as seen so far. The cycles from
  the accepted abort write to ABORTING, and from its end to the register
  read, are checked only at the ports by the abort tests.
- ``abort_flood`` reports how often an in-order record meets a ready stored
  record at the last post FIFO place, but cannot force it, because the
  meeting depends on timing that the top level does not control. The
  ``unit_cpl`` reorder cases and the ``credit4`` task of ``order_cpl`` hold
  that case.
- The simulation bound of StoredPosted (``NX + 5`` ready cycles) is taken
  from the reorder term of the abort bound. The proofs use 4.

Upset campaign
--------------

``make faults`` (1,000 uniform points, 225 named points and 14 directed
ones, seed 1) reports every result-changing upset at both widths on the
final RTL: 296 of 296 uniform and 176 of 176 named at W = 64 (6,553 flops),
and 611 of 611 uniform and 182 of 182 named at W = 1,024 (25,020 flops).
On the RTL before the second copy of the operand substitute flag, one
uniform point at W = 64 (the flag upset in ITER of a constant-time INV)
gave a wrong result with DONE, and the copy was added for it.
One result in four is held back for one to four cycles, and every upset of
the job token or its parity in the transfer cycle ended as FAULT in its own
context and slot. What the campaign does not reach:

- Flops outside the core and the token check of ``slx_cpl``. The result RAM
  of ``slx_cpl`` and its read path to the AXI write data and the key port
  come after the port fold, so the residue check does not cover them.
- The status, flags and iteration count of an offered result. The token
  parity and route cover the job token only.
- The update-aligned zero flags of ``slx_ctl``. An upset of them in the cycle
  that the zero is reached changes the number of lag updates, which gives a
  different but valid Bezout pair that the checker does not report.

Weaknesses
----------

- The mutant proofs stop at a wall-clock timeout of 900 s. A machine that
  leaves the m22 proof less than a twenty-fifth of a core can reach it.
- The job parity turns every upset of the held job token into FAULT, also in
  fields that are no longer read, and the control checks of ``slx_ctl``
  rerun a job for every upset of the op register or delta. Some jobs that
  would have completed correctly therefore end as FAULT or rerun.
- The constant-time bound ``N_ct(w) = floor(1.75*w)`` is met exactly by the
  worst case at w = 3 to 7, 9 and 10, so it has no margin there.
  Above w = 12 the worst case comes from a search, which gives only a lower
  bound.
- ``make test`` runs the one-core W = 64 list from two seeds of the random
  initial state and every other build from one, and every test from seed 1
  of its own stimulus (``+SEED`` and the vector seed, which
  ``scripts/top_tests.sh`` fixes). By hand, initial-state seeds 3 to 11 of
  the one-core W = 64 list, 4 and 5 of the two-core list and 4 of the
  one-core W = 256 list passed, as did stimulus seeds 2 to 7 of the two
  W = 64 lists and 2 to 4 of the W = 256 list.
- A stale word stays on the operand stream for only a cycle or two after
  its ID is freed in ``key_stale_wait`` and ``key_stale_held``, and for one
  cycle in ``key_stale_reuse``. At W = 64 we have seen ``key_in_ready_o``
  low only where key words meet operand beats of a public job on the same
  core, and ``key_stale_reuse`` does not arrange that. The rule is checked
  against a request that needs the freed ID in the cycle after the word,
  never while the word waits.
- ``key_timeout_edge`` moves key words across the KEY_TIMEOUT deadline only
  while the word buffer is free. A hold by an operand beat of a public job on
  the same core cannot be placed on a chosen cycle from the ports, so a
  final word held across the deadline by such a beat is not tested.
- A key manager that breaks the key port rules can have a word taken as a
  word of another request with the same ID, and a key word that arrives in
  the cycle of its request's handshake is dropped.
- The packet of an ABORTED secret job keeps its ID until it is sent or
  abandoned, so while the key result stream is stalled a new secret request
  can wait for a free ID until the result timeout frees one. The cycle
  count of a constant-time secret job is fixed only for a key manager of
  fixed timing.
- ``key_out_stuck`` times a core's wait for a result slot from the first
  DBG_STATUS read that shows SLOT, which can be a few tens of cycles after
  the wait began, and its per-record deadline adds an allowance of
  ``160 + 2*W + 2*L`` cycles for the job itself, which is not a figure of the
  specification. Its check of the cleared result slots reads only the slots
  cleared last, because the first ones are refilled at once by the waiting
  results.
- With the reset value of KEY_TIMEOUT (2^20 cycles), a public job staged
  behind a stalled key result stream can wait about ``2*NC*2^20`` cycles,
  7.3 ms with two cores at 575 MHz, before its core frees a slot. Software
  that shares the engine between contexts should lower KEY_TIMEOUT to what
  its key manager needs.
- A record of an aborting context taken for posting before its packet is
  cut reads DONE, although the key manager never receives the result. The
  interface specification allows DONE and KEY_ERROR there.
- ``reorder`` cannot see which core takes which job, and counts only the
  short results written before the long job's record.
- ``duplicates`` lists same-shape runs in port lists, instance connections,
  case tables and testbench declarations, among them the decoder outputs
  that ``slx_seq`` passes through from ``slx_seq_decode`` and the directed
  abort cases of ``unit_stage``, which differ in their order of aborts. They
  are left as they are.
