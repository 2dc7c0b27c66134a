Known issues
============

This is the one list of targets not met, checks that fail or have not run,
and weaknesses found in the design and its verification. A failing check is
named here as ``check:NAME``, and the test summary reports it without failing
the run. Every unit and feature of the requirements is built.

Release status
--------------

Release 1.0 is not declared, because ``slx_cpl`` misses hold at BC by
0.5 ps and four units have not been laid out on the final flow
configuration (see below). Nothing else that is listed here
is known to corrupt a result or hang the engine.

Layout
------

- The layouts of ``slx_dma``, ``slx_ring``, ``slx_stage`` and ``slx_cpa``
  were made before the six AO and OA cell families were left out of
  synthesis. Their figures are for the same RTL with the full cell set, and
  they have not been repeated with the committed ``syn/config.mk``, so
  ``make pnr`` is not shown to reproduce them. Each run needs the machine
  to itself for up to an hour and a half.
- ``check:pnr_slx_cpl`` (W = 128): two runs on the final RTL and flow
  configuration finished with every net routed and no router violation,
  and missed hold at BC. The first (52,034 instances after global routing)
  ended at -19.9 ps on a data pin of a reorder RAM macro, whose clock pin
  gained about 25 ps on its routed leaf net. Hold at the macro clock pins
  is now repaired against 30 ps more uncertainty. The second run, with that
  repair, ended at -0.5 ps on an input path from ``res_wr_data_i`` to the
  result slot storage, repaired to the 5 ps margin at global routing
  (setup +72.7 ps at WC, hold +25.3 ps at WC, 141,265 instances). That is
  the best figure. ``syn/config.mk`` now repairs ``slx_cpl`` to a 10 ps
  margin, as for ``slx_cpa``, ``slx_ctl`` and ``slx_regs``, and that
  setting has not been run.
- ``slx_core`` is laid out unit by unit at W = 64. The paths between its
  units are timed only by ``make synth``.

Proofs not closed
-----------------

``make formal`` runs the z3 ring step and the proof files listed in the
test plan. It is not part of ``make ci``, because the constant-time proof
takes up to 37 minutes per task. ``make formal-ci`` runs the ring step and
the shift, zero-detect, algebra, ``ctl_upset`` and bounded ordering proofs
in ``make ci``.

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
- ``order_cpl`` (depth 13) and ``order_ring`` (depth 16) are bounded.
  AbortEnds is proved unbounded by ``order_abort`` (k-induction with helper
  invariants) with 43 cycles on the ``order_ring`` harness and 27 with a
  one-cycle read DMA. Only the 27-cycle bound was shown to fail one cycle
  lower. Its longest abort reachable from reset may be a cycle shorter than
  26, because the induction step may start with all 16 beats due at once.
- ``check:formal_order_pdr``: both tasks time out undecided (the cpl task
  after 30 minutes with 3 of 13 assertions proved, the ring task after 45
  minutes with 27 of 56). Those runs asserted an older abort bound of 37
  cycles, which was too short. The ring task now asserts the 43-cycle bound
  that ``read2`` of ``order_abort`` proves on the same harness. With that
  bound it has only been run for 4 minutes, on one core, to check that it
  starts, and it proved 27 of its 56 assertions there, none of them
  AbortEnds, PopInOrder or PopReserved.
- The abort bound ``C + k*L + S`` of the interface specification is worked
  out by reading ``slx_ring``, ``slx_stage``, ``slx_cpl`` and ``slx_dma``.
  It is loose by design and is not proved. The abort tests end far inside
  it (at most a few thousand cycles against bounds of 8,552 to 318,536), so
  its terms are checked only for being large enough.
- In the top-level builds AbortEnds counts the cycles in which the ring
  holds the context in ABORTING, with ``L`` and ``S`` as seen so far. The
  cycles from the accepted abort write to ABORTING, and from its end to the
  register read, are checked only at the ports by the abort tests. ``S`` is
  taken from the key manager model, which knows the context of each packet
  from its own plans, because the key result stream carries only the ID.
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
final RTL: 283 of 283 uniform and 176 of 176 named at W = 64 (6,546 flops),
and 603 of 603 uniform and 182 of 182 named at W = 1,024 (25,013 flops).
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
  worst case at w = 3, 4, 5, 6, 7, 9, 10 and 11, so it has no margin there.
  Above w = 12 the worst case comes from a search, which gives only a lower
  bound.
- A constant-time INV at W = 1,024 spends 152 cycles outside the reduction,
  close to the 160-cycle budget.
- ``make test`` runs the one-core W = 64 list from two seeds of the random
  initial state and every other build from one. Seed 3 of that list was run
  by hand and passed.
- ``irq_timeout`` never writes COAL_TIMEOUT to 0 while a timer runs, and
  never lengthens the timeout in the cycle in which the old one passes.
- In ``key_stale_wait`` and ``key_stale_held`` the stale word stays on the
  stream for only a cycle or two after its ID is freed, and no secret job is
  waiting for an ID meanwhile. The rule that keeps the ID out of use is
  therefore seen only as the absence of a request with that ID, never
  against a request that needs one.
- A key manager that breaks the key port rules can have a word taken as a
  word of another request with the same ID, and a key word that arrives in
  the cycle of its request's handshake is dropped.
- The packet of an ABORTED secret job keeps its ID until it is sent, so
  while the key result stream is stalled a new secret request can wait for a
  free ID. The cycle count of a constant-time secret job is fixed only for a
  key manager of fixed timing.
- ``reorder`` cannot see which core takes which job, and counts only the
  short results written before the long job's record.
- ``duplicates`` lists same-shape runs in port lists, instance connections,
  case tables and testbench declarations, among them the decoder outputs
  that ``slx_seq`` passes through from ``slx_seq_decode``. They are left as
  they are.
