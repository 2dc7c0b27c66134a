Known issues
============

This is the one list of features not yet built, targets not met or not yet
measured, weaknesses found and tests that fail. A failing check is named here
as ``check:NAME``, and the test summary reports it without failing the run.

Features not built
------------------

Every unit and feature of the requirements is built. The targets that are
not met or not measured are listed below.

Upset campaign misses
---------------------

``make faults`` (1,000 uniform points plus 225 named points, seed 1) meets
the 99% target at W = 64 and at W = 1,024. Every core flop is in the upset
table, the control checks of ``slx_ctl``, the held token parity of
``slx_seq`` and the rotated residue of ``slx_chk`` included (6,510 flops at
W = 64 and 24,977 at W = 1,024, as Yosys counts them). The nine flops of the
registered field expectations in ``slx_chk`` and the token parity and route
carried to ``slx_cpl`` came after this run. They are in the table (6,546
flops at W = 64), and the full campaign has not been run with them.

=========  =====================  ====================
W          Uniform points         Named points
=========  =====================  ====================
64         100.00% (322 of 322)   99.46% (183 of 184)
1,024      100.00% (613 of 613)   100.00% (176 of 176)
=========  =====================  ====================

One upset is missed, at W = 64 on a named point. Bit 1 of ``red.zero_q``
flipped at cycle 62 of 117 of a fast XGCD (SQ_ITER, point 1230,
``A = 0x45f52f3ca2274000``, ``B = 0xd0a55ede53f68000``) changes the
iteration count only. The gcd and the Bezout pair are correct.

The one-hot check of the op register and the predicted parity of delta
report through the post check, so the earlier misses on ``ctl.op_q`` and
``ctl.delta_q`` now rerun.

The job token is now checked by ``slx_cpl`` where it takes the result, and
the campaign testbench holds one result in four back for one to four cycles
and builds the token check of ``slx_cpl`` beside the core. A short run
(``scripts/faults.sh 64 200 5 1``, 200 uniform and 45 named points and 14
directed ones) reported 50 of 51 result-changing uniform upsets (98.04%) and
34 of 34 named ones. Eight directed points upset the token, its parity or
its route while the result was offered, seven of them in the transfer cycle
itself. Every token and parity upset ended as FAULT in its own context and
slot, and the route upset was masked. Of the 245 drawn points, 66 held their
result back. Two uniform points landed on an offered result (on
``seq.count1_q`` and ``red.b0_q``, both masked), and none in the transfer
cycle. The eight new directed points renumber the drawn ones, so seed 1 now
draws other jobs and upsets than in the full run above.

The one miss of that run was a hang. Bit 4 of ``seq.pc_q`` flipped at
cycle 5 of 94 of a fast INV (SQ_LOAD, point 131) moved the load counter past
the last load word, so the CPA never finished PRE. ``slx_seq`` now fails the
load when the counter passes the last word and the CPA drain, and the job
reruns. The same short run on that RTL reported 51 of 51 uniform and 34 of
34 named result-changing upsets, the ``pc_q`` point among them.

The campaign covers the core's flops only. The result RAM of ``slx_cpl`` and
its read path to the AXI write data and the key port come after the port
fold and are not covered by the residue check.

Failing checks
--------------

Apart from the failures named below, no check of ``make ci`` is known to
fail. The mutant rows m01, m06 and m22 pass on the SymbiYosys equivalence
proofs that ``make ci`` runs as the checks ``mutant_proof_m01``,
``mutant_proof_m06`` and ``mutant_proof_m22``, and m04 on its waiver.

- m04 remains waived on reasoning alone, with no proof.

Proofs not closed
-----------------

``make formal`` runs the ring step and eleven proof files, listed with their
depths and times in the test plan. It is not part of ``make ci`` because the
constant-time proof takes up to 85 minutes per task, the Bezout run proof
about 20 minutes and the wide run proofs 40 minutes each. The ring step, the
shift, zero-detect and algebra proofs and the two bounded ordering proofs run
in ``make ci`` through ``make formal-ci`` (24 s in all before the ring
step, which adds about a minute).

- No proof asserts the Bezout identities on every cycle directly. They are
  closed by the chain of links in the test plan, at W = 8 for the links that
  read the RTL (load, run8, the step tasks and hold8) and at every W for the
  start, ring and exact-division links of ``ring_step``. The per-line rules
  of the step tasks (``slx_fv_red_props``) and the rule table of
  ``ring_step`` agree by reading, and no tool compares them. Asserting the
  identities on every cycle did not close: 3-induction with the identities
  among the run invariants (smtbmc yices, W = 8) was stopped undecided after
  6 minutes, a bounded run of 22 steps with them (abc bmc3, one of eight
  cases) did not finish its sixth step in 3 minutes, and the one-step
  algebra at W = 8 alone was stopped undecided after 4 to 6 minutes (yices
  and bitwuzla). The products of free a0 and b0 make these hard for the
  solvers.
- ``check:formal_bezout_w12`` and ``check:formal_bezout_w16``: the Bezout
  step, run and hold proofs close at W = 8 only. The run proof at W = 12
  (``make formal``, smtbmc yices, 1-induction) passed its base case, and its
  induction step was still undecided when the 40-minute limit stopped it.
  It shared one core with the constant-time errors task. At W = 16 the base
  case also passed and the step was undecided at the same limit, run at low
  priority beside that task, so it had a small fraction of one core. No
  strengthening was added for these runs, because the run invariants of
  ``slx_fv_loop`` already take W as a parameter.
- Termination is bounded (depth 20) and only at W = 8. The constant-time
  proof is bounded at depth 104 and only at W = 8, and it takes the
  arithmetic flags from the other proofs rather than from the datapath. It
  does not cover secret jobs (with their zeroization) or a result slot or
  handshake that is not ready.
- The ordering proofs cover ``slx_cpl_reorder`` and ``slx_ring`` apart, not
  ``slx_ring`` and the whole ``slx_cpl`` together. The result slots, the
  write path and the notice that ``slx_cpl`` returns to the ring are modelled
  by free inputs and are not proved.
- Both ordering proofs in ``make ci`` are bounded (``order_cpl`` at depth 13,
  ``order_ring`` at depth 16). The core of the ring harness may stay busy
  for ever, and the only liveness rules are the read DMA, the error path
  and, for a context that is aborting, the completion writer, each
  answering within 2 cycles. Depth 16 takes 10 s with smtbmc yices now
  that AbortEnds is left out of ``order_ring``. With it, the same depth took
  104 s and a depth-20 run was stopped after 7 minutes at step 19, which is
  why the CI run was cut to 16.
- AbortEnds is proved by ``order_abort`` with a bound of 43 cycles on the
  ``order_ring`` harness and of 27 with a one-cycle read DMA. The 37-cycle
  bound once worked out for that harness did not count two aborted entries
  of the other context taking the error output ahead of the last entry.
  Counted as in the test plan's sequence, that abort lasts 42 cycles, so 37
  is likely too short. Only the 27-cycle bound was shown to fail one cycle
  lower, and the ring task of ``order_pdr`` still asserts 37.
- ``order_abort`` took 734 s (read1) and 1,328 s (read2), each with two
  solver processes, so it runs in ``make formal`` and not in ``make ci``.
- Every top-level build binds the ring and completion ordering properties.
  There AbortEnds counts the cycles in which the ring holds the context in
  ABORTING, against ``C + k*L + S`` with ``L`` and ``S`` as seen so far. The
  cycles from the accepted abort write to ABORTING, and from its end to the
  register read, are checked only at the ports by the abort tests.
  ``unit_ring`` keeps its bound of 1,024 cycles.
- ``S`` is taken from the key manager model, which knows the context of each
  result packet from its own plans, because the key result stream carries
  only the request ID.
- The abort bound of the interface specification is worked out by reading
  ``slx_ring``, ``slx_stage``, ``slx_cpl`` and ``slx_dma``, counting each burst
  that can be answered before the last record of the context as one memory
  latency. It is loose by design and has not been proved. The count takes one
  record of every other context ahead of each record of the aborting
  context, which is what the round-robin read of the reorder storage gives.
  A record that arrives in order bypasses that storage only while no stored
  record is ready, so it cannot take the place of a stored read.
  StoredReadInTurn checks this in simulation, and ``order_cpl`` proves it
  to depth 13 at two contexts with four credits each.
- The top tests ``abort_blocked``, ``abort_key`` and ``abort_halted`` check
  every abort against the bound of the specification. In the last two-core
  ``make ci`` run the longest of 35 aborts took 52 cycles, far inside bounds
  of 8,552 to 48,014 cycles. The
  bound itself is not reached by any test, so its terms are checked only for
  being large enough in these runs.
- ``abort_flood`` floods the ports with records of other contexts while the
  aborting context has ``J - 1`` records in the reorder storage behind a
  job held on a halted core. The memory holds WREADY low in 95% of cycles.
  The table gives the runs made before the bypass rule above, alone on
  each build of the top list with two or more contexts, as
  ``scripts/top_tests.sh`` runs it (seed 1). Every abort ended within the
  bound, and the last record of the aborting context never waited behind
  more write bursts than the write terms of ``k``. After its first record,
  at most ``NX - 1`` records of other contexts were written between two of
  its records, which the test now requires.

  ======  =====  ========  ==============  ========  ============  ===========  ===========
  W       Cores  Contexts  Abort (cycles)  Bound     Writes ahead  Write terms  Longest run
  ======  =====  ========  ==============  ========  ============  ===========  ===========
  64      1      8         992             26,796    41            146          7
  64      2      8         1,548           39,888    74            248          7
  256     1      8         904             26,912    42            146          7
  256     2      8         1,906           65,420    75            248          7
  512     3      16        7,213           318,536   196           638          15
  1,024   2      8         4,768           164,384   49            336          7
  2,048   1      16        1,110           56,740    64            500          15
  ======  =====  ========  ==============  ========  ============  ===========  ===========

  Writes ahead counts the write bursts answered between the abort write and
  the response of the last record of the aborting context. The longest run
  is the most records of other contexts written between two of its
  records. The bounds are large because the stalled W channel makes ``L``
  90 to 451 cycles. Run by hand with the testbench seeds 2 to 5 (``+SEED``) at W = 64
  with one and two cores and at W = 256 with one and two cores, the aborts
  took 504 to 2,792 cycles and the longest run stayed at 7.

  With the bypass rule, only the W = 64 one-core and W = 256 two-core
  builds were run again (seed 1). At W = 64 the abort took 992 cycles with
  41 writes ahead and a longest run of 7, and no in-order record met a
  ready stored record at the last post FIFO place. At W = 256 it took 2,086
  cycles (bound 65,420) with 78 writes ahead and a longest run of 7, and
  there were 4 such edges, 3 of them with the record of context 0 ready.
  The same testbench on the RTL before the rule also gave 4 such edges at
  W = 256, and there the bypass took the place, 9 records of other contexts
  were written between two records of context 0, and the test failed. The
  last-place count depends on timing that the top level does not control,
  so it is reported and not required. ``unit_cpl`` holds the directed case.
- ``check:formal_order_pdr``: both tasks time out undecided. The cpl task
  ran 30 minutes on one shared core, proved 3 of its 13 assertions and
  reached frame 16 on the rest. The ring task on the current ring, with the
  core free to stay busy and the 37-cycle bound, was run alone for 45
  minutes on one core of the loaded machine and stopped undecided, with 27
  of its 56 assertions proved and frame 30 reached. Which of them were
  proved was not recorded. The sby timeout counts from the start of the
  whole file, so with ``JOBS=1`` the ring task gets no time after the cpl
  task, and in an earlier run sby did not exit after its timeout until it
  was stopped by hand. ``scripts/formal.sh`` now stops a file with a timeout
  option 5 minutes past it.
- The constant-time proof passes both tasks at depth 104 on the RTL with
  the debug unit and the debug request tied idle. The errors task took 85
  minutes on one shared core (63 minutes of CPU). The valid task ran alone
  on a core of its own on the RTL of commit 5907d07 and passed in 60 minutes
  (56 minutes of CPU). The ``slx_ctl`` and ``slx_seq`` changes for the upset
  checks of the op register, delta and the result token came later, and
  neither task has been run on them. ``make ci`` does not run this proof.
  The registered sign and field expectations of ``slx_chk`` feed only
  ``port_ok_q``, which this proof cuts. For both tasks, the AIG that sby
  builds from the RTL with them is combinationally equivalent to the one
  built from the RTL before them (``cec`` in ``yosys-abc``, same inputs,
  latches and outputs). A run of ``scripts/formal.sh ct`` on that RTL shared
  one core with other work and was stopped after 27 minutes, with no failure
  up to step 51 (valid) and step 49 (errors).
- On the RTL with the debug unit, shift, zero, algebra, the Bezout step, run
  and hold tasks and all eight termination cases pass. The step tasks took
  10 minutes in all.

Timing and layout
-----------------

``make synth`` synthesizes with Yosys and times with OpenSTA at the ASAP7
slow corner against 1,739 ps, before placement (ideal clock, no wire load).
Each unit stays a module of its own, with the logic below it flattened into
it, so the report lists cells per unit. When a unit is run alone, a port
that a flop drives in the full design gets an input delay of 100 ps (the
clock-to-output delay of a reset flop). Every other port keeps 30% of the
period.

We ran the five steps of ``make synth`` one at a time, each pinned to one
core beside layout runs, with the command of its Makefile line under
``scripts/run_check.sh``. All five pass. The ``slx_top`` and ``slx_core``
runs read the RTL that registers ``core_busy_i`` in ``slx_regs`` and lets
the count inputs of ``slx_regs`` enable their counters. The ``slx_chk``
change that takes ``sign_i`` out of the port comparison is not in this RTL.
The three W = 1,024 runs were made before the ``slx_regs`` changes, which
none of them reads.

The checks and their commands, with the time each took:

- ``synth_ctl_w1024`` (18 s): ``syn/synth.sh slx_ctl rtl/common.f
  rtl/core.f W=1024``
- ``synth_bezout_w1024`` (347 s): ``env SYNTH_ABC=fast syn/synth.sh
  slx_red_bezout rtl/common.f rtl/core.f W=1024``
- ``synth_red_w1024`` (329 s): ``env SYNTH_ABC=fast
  SYNTH_BLACKBOX=slx_red_bezout syn/synth.sh slx_red rtl/common.f
  rtl/core.f W=1024``
- ``synth_core_w128`` (1,101 s): ``env SYNTH_BLACKBOX=slx_red_bezout
  syn/synth.sh slx_core rtl/common.f rtl/core.f W=128``
- ``synth_top_w128_c1`` (2,729 s): ``syn/synth.sh slx_top rtl/top.f W=128
  NUM_CORES=1``

``slx_top`` at W = 128 with one core is 251,905 cells (29,432 flops) and
meets the clock at every endpoint. The worst slack is +125.1 ps, from the
pass counter of ``slx_seq`` (``pc_q``) through the fold word select of
``slx_cpa`` into the residues of ``slx_chk`` (``res_sum_q``, 305
endpoints). Under GNU ``time -v`` no process of the run went above
0.9 GB. Each unit below has the worst slack of the paths that end in it:

=============  ========  ======  ===========  ============================================
Unit           Cells     Flops   Worst slack  Worst path
=============  ========  ======  ===========  ============================================
``slx_regs``   13,711    1,880   +471.6 ps    write address to the context configuration
``slx_ring``   20,836    3,861   +800.9 ps    configuration of ``slx_regs`` to ``sq_fetch_q``
``slx_dma``    8,456     1,756   +714.0 ps    ``m_axi_awready_i`` to a write queue pointer
``slx_stage``  16,363    2,350   +335.7 ps    ``key_in_valid_i`` to the key request
``slx_cpl``    62,649    11,711  +606.0 ps    reorder ``expected_q`` to the read payload
``slx_key``    2,520     383     +568.4 ps    ``key_in_valid_i`` to ``id_epoch_q``
``slx_red``    71,162    2,334   +895.2 ps    sequencer state to the triple ``a3_q``
``slx_ctl``    2,233     254     +450.4 ps    ``slx_seq`` to the u select copies
``slx_cpa``    15,577    1,481   +429.8 ps    job token of ``slx_seq`` to a lane pair sum
``slx_chk``    29,605    2,177   +125.1 ps    ``pc_q`` of ``slx_seq`` to ``res_sum_q``
``slx_seq``    6,750     987     +490.5 ps    slot state of ``slx_stage`` to ``ct_count_q``
``slx_dbg``    2,031     254     +1,004.2 ps  sequencer state to ``chunk_q``
``slx_top``    12        4       +1,137.3 ps  ``debug_en_i`` to the strap synchronizer
=============  ========  ======  ===========  ============================================

After these runs, ``slx_chk`` registers the sign and the field expectations
of the port comparison. Alone at W = 64 (``syn/synth.sh slx_chk rtl/common.f
rtl/core.f W=64``, every input at 30% of the period) it meets the clock with
+219.7 ps, and the port comparison has +688.7 ps.

The ``slx_top`` row holds the reset and strap synchronizers. The outputs
of ``slx_top`` have at least +528.4 ps, from the key word read pointer of
``slx_cpl`` to ``key_out_valid_o``. Other paths of note in this run:

- The carry vectors of the checker residues (``res_carry_q``) are reached
  with +153.7 ps. The previous run, before the ring, staging, completion
  and register changes and the upset checks of the core, had +183.1 ps from
  the sequencer to these residues.
- The resolver registers of the inverse check are reached from the product
  digits (``digits_m_q``) with +292.8 ps.
- The port comparison that sets ``port_ok_o`` has +309.0 ps, from
  ``cpa_zero_data_o`` of ``slx_seq``.
- ``key_in_valid_i`` enters with 30% of the period and reaches the key
  request registers of ``slx_stage`` with +335.7 ps.
- The register-port write address reaches the context configuration with
  +471.6 ps (1,392 endpoints). A run of the same command on RTL that was
  not recorded had been reported to fail by 16.5 ps on this path. It does
  not fail here.
- The busy counter of ``slx_regs`` now counts the registered
  ``core_busy_i``, and its carry chain has +507.2 ps.

An earlier ``slx_top`` run, before the residue of g was registered and
before the coefficient and modulus terms of the inverse check were
registered in ``slx_chk``, failed at six endpoints by up to 262.7 ps on two
paths from ``slx_seq`` into ``slx_chk``.

``slx_core`` at W = 128 with the Bezout variables as black boxes is 65,398
cells (6,439 flops) and meets the clock with +140.6 ps, from the job token
of ``slx_seq`` (``job_q``) to the checker residues. The port comparison has
+418.4 ps and the resolver registers +306.9 ps. In that run
``word_valid_i`` is taken as a flop output, as it is in ``slx_stage``. On
the RTL of the previous run, with 30% of the period on it instead, the
core failed by 84.3 ps into the checker residues.

``slx_core`` at W = 1,024 did not finish technology mapping in an hour as one
run, so ``make synth`` times its units at that width alone. The Bezout
variables are left as black boxes in the ``slx_red`` run. ``slx_red`` and
``slx_red_bezout`` are mapped with ``syn/abc_fast.script``, a single mapping
pass in place of the five of the flow's speed script, which did not finish
the whole core in an hour. All three runs meet the clock:

==========================================  ========  ======  ==================================
Run                                         Cells     Flops   Worst slack
==========================================  ========  ======  ==================================
``slx_ctl``                                 4,191     1,237   +359.4 ps (bit lengths at 30%)
``slx_red_bezout`` (the u variable)         89,595    2,054   +622.9 ps (state to the drop port)
``slx_red`` without its Bezout variables    67,381    8,454   +920.1 ps (constant load)
==========================================  ========  ======  ==================================

The iteration path is covered as follows:

- Within a Bezout variable, from its own state flops through the candidate
  trees, the late-select mux and the shift correction back to the state, the
  slack is +1,014.5 ps. From the select copies it is +995.3 ps.
- The sum trees of the primary variable feed the partner's mux through ports
  of ``slx_red_bezout``. Against an output delay of 30% of the period these
  ports have +658.7 ps, and the dropped bits of the quarter step
  (``shared_drop_o``) have +622.9 ps. The partner's mux behind them is not
  in this run.
- For a and b, state to state, the slack is +1,057.7 ps, and from the select
  copies +1,208.2 ps. The carry-free zero detect of the 1,026-bit state
  reaches the zero flags with +1,179.1 ps.
- In ``slx_ctl``, from the low-bit and zero flops of ``slx_red`` through the
  low-bit adders, the late select of the op in flight and the decode of the
  next op to the select copies, the slack is +428.3 ps.
- The upset checks of ``slx_ctl`` end in their own flops. The predicted
  parity of delta is reached from the bit lengths with +465.3 ps. The same
  command on the RTL before the checks gave +368.1 ps from the bit lengths
  and +439.8 ps from the low bits, so the checks cost 8.7 and 11.5 ps on
  these two paths.
- ``slx_chk`` registers the residue of g after its rotation by the common
  power and its sign, and registers the field expectations beside it, so
  ``port_required_i`` (+985.9 ps) is the only input that still reaches the
  port compare directly. Alone at W = 64 (``syn/synth.sh slx_chk
  rtl/common.f rtl/core.f W=64``, 29,365 cells, every input at 30% of the
  period) it meets the clock with +219.7 ps, into the fold residues. The
  worst path into ``port_ok_q`` starts at the registered expectations
  (+688.7 ps). The new registers are reached from ``power_residue_i``
  through the rotation and the sign select with +546.9 ps, and from
  ``sign_i`` with +923.6 ps. Before the change the compare path started at
  ``sign_i`` (+230.1 ps), with ``port_expect_i`` next (+252.4 ps). Slacks by
  start point are read by OpenSTA from the netlist that the command writes.
  The layout run of ``slx_chk`` has not been repeated on this RTL.
- The fold residues of ``slx_chk`` are reached from ``fold_first_i``
  (+219.7 ps) and ``start_exponent_i`` (+235.2 ps). Both select the weight
  exponent, which drives the shift selects of four 61-bit rotations ahead
  of three carry-save levels. From ``exponent_q`` the same path has
  +654.7 ps, so the input budget of 30% is what makes it tight. We found no
  cheap fix that keeps the ports cycle-exact. A rotation written as one
  shift of the doubled word, with a decoded sign row, gave +195.9 ps with
  the same command, so the RTL keeps its rotation. Registering the exponent
  ahead of the first word would change when ``start_exponent_i`` is
  sampled.

What the unit runs leave out:

- Paths between the units of ``slx_core`` other than the flop-driven ports.
  ``cmd_i`` and the bit lengths from ``slx_seq`` keep 30% of the period.
- ``slx_cpa``, ``slx_chk``, ``slx_seq`` and ``slx_dbg`` at W = 1,024. Their
  datapaths are word-serial, and at W = 128 they meet the clock with the two
  fixes above. ``slx_dbg`` alone at W = 1,024 has +622 ps.
- The load that the debug readout and the word readout put on the state
  flops at W = 1,024. At W = 128 inside ``slx_top`` every path into the
  state flops of ``slx_red`` has at least +966.1 ps.

The layout flow synthesizes each unit itself. Its cell counts, at the sizes
of ``make pnr``, are below. ``slx_ring`` was taken on the RTL before the key
unit and the debug window were merged, the others on the current RTL. Every
unit is below 40,000 cells, so none is split further.

=============  ===============  ========
Unit           Size             Cells
=============  ===============  ========
``slx_key``    one core         2,546
``slx_dma``    one core         8,370
``slx_regs``   W = 128          12,961
``slx_stage``  W = 128          13,809
``slx_ring``   W = 128          22,270
``slx_cpl``    W = 128          38,736 and three 32 x 46 register files
``slx_dbg``    W = 64           1,476
``slx_ctl``    W = 64           1,763
``slx_seq``    W = 64           6,794
``slx_cpa``    W = 64           15,695
``slx_chk``    W = 64           30,072
``slx_red``    W = 64           36,126
=============  ===============  ========

A unit is laid out with ``scripts/pnr.sh UNIT``, which reads the flow's
reports with ``scripts/pnr_check.py``. The check fails on a missing figure,
an unrouted design, a router DRC violation or a negative setup or hold
slack at either corner. The unit constraints differ from a chip boundary in
four ways:

- Input delays are taken from the clock pin of a flop inside the unit
  (``-reference_pin``), because the partner flop sits on the same clock
  tree. Taken from the clock port, the 20 ps minimum left every input 80 to
  150 ps short of hold once the clock tree was built.
- A port that a flop of another unit drives directly in ``slx_top`` gets the
  fast-corner clock-to-q of that flop as its minimum input delay, 36.5 ps for
  the reset flop ``DFFASRHQNx1_ASAP7_75t_R`` and 46.2 ps for the data flop
  ``DFFHQx4_ASAP7_75t_R`` (RVT FF library, smallest slew and load). The
  ports were found by tracing every unit input to its driver in ``slx_top``
  elaborated by Yosys at W = 64 with one core, and are listed per unit in
  ``syn/constraint.sdc``. A port driven by logic, or by a mix of flops and
  logic (``status_i`` and ``dbg_rsp_i`` of ``slx_regs``), keeps 20 ps.
- The unit reset has a minimum input delay of 100 ps, a clock-to-q and four
  buffers of the top-level reset tree. With 20 ps, hold repair put about
  280 ps of buffers on the reset of ``slx_regs``, and its recovery check
  then failed by 5.7 ps.
- Hold is repaired to a margin of 5 ps, 10 ps in ``slx_cpa`` and
  ``slx_ctl``, and hold repair may add buffers up to 60% of the instances
  (``syn/repair.tcl``). Without the margin, ``slx_key`` lost 1.8 ps of hold
  slack in detailed routing.

Hold repair adds thousands of buffers in some units. We looked at the hold
slack at BC after clock tree synthesis and before any repair, with the
flow's own placement parasitics, in ``slx_dma`` and ``slx_stage``. Two kinds
of endpoint make up nearly all of the repair:

- Enabled flops. The path from a flop's own Q through its enable mux back to
  D has +2 to +4 ps of hold slack. Launch and capture share one clock pin,
  so there is no skew, and the slack is the clock-to-q (about 49 ps) and the
  mux (about 12 ps), less the 50 ps clock uncertainty and the library hold
  time (about 9.5 ps). The uncertainty of the SDC applies to hold as well as
  setup. The 5 ps repair margin then puts a buffer on every such flop, so
  the buffer count follows the number of enabled flops in FIFO, RAM and job
  storage. In ``slx_stage`` this is 1,750 of the 1,997 endpoints below the
  margin (642 job slot, 512 operand storage and 498 read data flops). In
  ``slx_dma`` it is 852 of 1,243.
- Inputs that reach a flop through one or two gates. With a 20 ps minimum
  they violate by up to 30.8 ps, so each needs two or three ``BUFx2``
  buffers. Before the change above, ``slx_stage`` had 857 such endpoints
  (710 of them from ``disp_job_i``) and ``slx_dma`` 709 (320 from
  ``wr_req_i``). With the flop clock-to-q on flop-driven ports this drops
  to 150 and 387. Most of what is left is ``key_word_data_i``
  of ``slx_stage``, which comes from logic in ``slx_key``, and
  ``wr_data_i`` and the AXI read data of ``slx_dma``.

The reference pin is not the cause. Its clock latency at BC was 123.1 ps in
``slx_dma`` and 116.5 ps in ``slx_stage``, against capture latencies of 115
to 141 ps, so it adds at most about 16 ps of skew to an input path. The worst
``slx_dma`` input path, for example, needs 198.3 ps (capture latency
138.7 ps, uncertainty 50 ps, hold time 9.6 ps) and arrives at 177.5 ps
(reference 123.1 ps, input delay 20 ps, port buffer and two gates 34.4 ps).
The uncertainty is the largest single term on both kinds of path, but it
stays in the SDC unchanged.

The synthesis and layout runs above read the RTL before copied logic was
folded in ``slx_red_bezout``, ``slx_ram_1r1w``, ``slx_dma_rd``,
``slx_dma_wr``, ``slx_cpa``, ``slx_cpl``, ``slx_regs``, ``slx_chk``,
``slx_seq`` and ``slx_ring``, and before the half-modulus of ``slx_ctl``
became a shift. Each changed unit was shown equivalent to that RTL by the
Yosys equivalence passes (``equiv_make``, ``equiv_simple -seq 2``,
``equiv_induct``, ``equiv_status -assert``) at the ``make pnr`` parameters,
so the figures stand for the current RTL. These proofs are not part of any
make target.

These runs completed, each with ``scripts/pnr.sh UNIT`` as the step of
``make pnr`` for the unit.

=============  ========  =========  ========  =======  ========  =======  ==========  ======
Unit           Size      Instances  Setup WC  Hold BC  Setup BC  Hold WC  Router DRC  Routed
=============  ========  =========  ========  =======  ========  =======  ==========  ======
``slx_key``    one core      6,853     +46.0     +2.3    +360.5    +43.0           0  yes
``slx_dma``    one core     30,038    +188.0     +1.7    +422.6    +41.5           0  yes
``slx_ctl``    W = 64        5,885     +30.2     +2.4    +493.8    +18.7           0  yes
``slx_dbg``    W = 64        5,438    +444.2     +2.9    +548.0    +37.2           0  yes
``slx_seq``    W = 64       21,797    +118.2     +0.2    +387.3    +33.5           0  yes
``slx_ring``   W = 128      75,011     +78.4     +2.3    +355.6    +29.6           0  yes
``slx_stage``  W = 128      50,882    +108.6     +1.0    +406.4    +17.3           0  yes
``slx_cpa``    W = 64       49,014    +207.5     +6.3    +404.9    +44.0           0  yes
``slx_regs``   W = 128      49,535     +10.9     +2.4    +640.0    +29.2           0  yes
=============  ========  =========  ========  =======  ========  =======  ==========  ======

Slacks are in picoseconds, and the instances include the tap, fill and hold
buffer cells. ``slx_key``, ``slx_ctl``, ``slx_dbg`` and ``slx_seq`` are
placed at 45% utilization with a placement density of 0.55, the other
units at 30% and 0.40. An earlier ``slx_dma`` run at 45% was stopped for
time with 1,678 violations left by the first pass of detailed routing. At
30% the first pass left 1,604, the first repair pass 185, and routing
converged in 28 minutes on two threads. The unit carries 1,891 hold
buffers.

``slx_key``, ``slx_dma``, ``slx_dbg`` and ``slx_seq`` ran with 20 ps on
every data input, which is stricter than the flop-driven delays, so their
figures stand. The others ran on the current RTL and constraints:

- ``slx_ctl`` (21 hold buffers) now carries the upset checks. With the 5 ps
  hold margin it routed with no violation but failed hold at BC by 1.1 ps,
  from ``b0_low_i[4]`` into ``kb0_q[28]`` (+27.5 ps setup at WC). With a
  10 ps margin it meets both corners.

- ``slx_ring`` (20,845 cells from the flow's synthesis, 3,410 hold buffers)
  routed in 35 minutes, 22 of them detailed routing on five threads. The
  setup slack at WC was +10.4 ps after global routing, on the output
  ``cancel_ready_o`` from the status flops, and +78.4 ps in the extracted
  design.
- ``slx_stage`` (14,758 cells, 2,112 hold buffers) routed in 87 minutes,
  72 of them detailed routing on two threads. The first pass left 4,272
  violations, and the repair passes brought them to 791, 564 and then 0.
- ``slx_cpa`` (15,431 cells, 907 hold buffers) is repaired to a hold margin
  of 10 ps. The run before it, with 5 ps, routed with no violation and met
  setup (+199.8 ps at WC), but one hold path at BC failed by 0.7 ps in the
  extracted design, from ``start_i`` through an ``AO21x1_ASAP7_75t_R`` and
  one hold buffer into ``double_b_q``. That path had lost 6.5 ps from global
  routing.
- ``slx_regs`` (13,790 cells, 904 hold buffers) routed in 73 minutes, 62 of
  them detailed routing on two threads (4,320, 553, 236 and 0 violations).
  Its worst setup paths run from the count inputs (``count_error_i``,
  ``count_rerun_i``, 30% of the period) through the increment of a 32-bit
  job counter. The RTL gives these inputs as counter enables, but the flow's
  synthesis folds them into the carry chain of the increment. After global
  routing the path from ``count_rerun_i`` failed by 2.9 ps, and in the
  extracted design the worst is +10.9 ps, so the margin is thin.
  Registering these inputs as ``core_busy_i`` is would lift it, at the cost
  of a cycle of lag in JOBS_DONE and the other counters.

These checks fail or have not run:

- ``check:pnr_slx_red``: detailed routing did not finish. After global
  routing the setup slack at WC was +292.9 ps and the hold slack +5.7 ps,
  with 38,789 instances and 1,008 hold buffers. The first pass of detailed
  routing left 12,729 violations after 45 minutes, most of them end-of-line
  keep-out on M2 (7,221). The repair passes brought this to 2,621 and then
  2,046, and the run was stopped for time in the third, after 2 hours 24
  minutes of detailed routing, with the router at a peak of 12.6 GB. At 45%
  the first pass had left 13,473, and that run was killed by the kernel at
  9.9 GB while other runs shared the machine. A third run on five threads
  reached the same figures after global routing (+292.9 ps and +5.7 ps, 734
  hold buffers) and was killed by the kernel at 11.0 GB in the first pass
  of detailed routing, beside two other detailed routing runs. The unit
  needs about 13 GB in detailed routing and has to run alone. This is the
  best figure of three attempts.
- ``check:pnr_slx_cpl``: not routed on the current RTL. On the split RTL
  before the current one (30% and 0.40, 50,422 instances, 6,017 hold
  buffers) setup failed at WC after clock tree synthesis by 234.5 ps (total
  -357.8 ps, two output ports). The path ran from ``abort_i`` through the
  early posting of a slot and the round-robin pick of records without a
  write into ``err_ready_o``. An input-to-output path gets 30% of the
  period on each side, and the input delay is counted from a clock pin
  whose latency was 420 ps. The run was stopped there. The RTL now drives
  every output of ``slx_cpl`` from registers. It was synthesized alone with
  an ideal clock (``syn/synth.sh slx_cpl rtl/top.f W=128 NUM_CORES=1
  NUM_CTX=8``). It has 63,842 cells and a worst slack of +274.7 ps, and
  OpenSTA (``report_checks -from [all_inputs] -to [all_outputs]`` with the
  unit constraints) finds no path from an input port to an output port of
  that netlist. Its layout has not been run. On the unsplit RTL (38,736
  cells, 5,928 hold buffers) detailed routing was stopped for time at
  8,558 violations after 1 hour 45 minutes and 12.7 GB.
- ``check:pnr_slx_chk``: detailed routing did not finish. On the RTL that
  registers the rotated and signed residue of g and the field expectations
  (29,708 cells, 29,056 instances after global routing), the setup slack at
  WC after global routing was +19.7 ps and the hold slack +6.0 ps. The first
  pass of detailed routing left 7,268 violations on three threads, and the
  run was stopped for time in the first repair pass. An earlier run on the
  same RTL was killed by the kernel at 7.6 GB in detailed routing, beside
  two other layout runs. On the old RTL, setup failed at WC by 156.4 ps
  after global routing, from ``power_residue_i`` into ``port_ok_q``, and the
  first pass of detailed routing left 7,253 violations.
- ``slx_core`` at W = 64 is 74,156 cells, past the 60,000 cells that fill
  18 GB, so ``make pnr`` lays out its own units at W = 64 instead, each below
  40,000 cells.

End-of-line keep-out on M2 is the largest class of first-pass violations, and
its markers lie inside single cells. Mapped to the cell under each marker
(``detailed_route -droute_end_iter 0`` and ``1`` in OpenROAD on the
global-route database of the first ``slx_ctl`` run below), 96 of the 370 M2
markers of the first pass and 39 of the 57 left after the first repair pass
fall on six AO and OA cells (``AO221x1``, ``AO32x1``, ``AO222x2``, ``AO33x2``,
``OA222x2`` and ``OA33x2``), which are 76 of the 2,663 instances. Their five
or six short input pins sit on the 54 nm gate pitch and reach three or four M2
tracks each, so the stubs of neighbouring pins meet end to end. These cells
are 7.5% of the cells in the synthesis report of ``scripts/pnr.sh slx_red``
(2,070 ``AO221x1`` among 38,073) and 3.5% in ``slx_ctl``. Hold buffers and
flops carry few of the markers left after the first repair pass.

We ran ``NUM_CORES=1 scripts/pnr.sh slx_ctl`` with the hold margin of 5 ps,
as committed before and with the families of these cells (``AO221*``,
``AO222*``, ``AO32*``, ``AO33*``, ``OA222*`` and ``OA33*``) added to
``DONT_USE_CELLS``. That variable must be set with ``override`` and repeat
the platform list, because the platform file assigns it later. CPU time is
compared because both runs shared one core with other jobs. The repair
passes closed two passes sooner, and the stubborn-tile pass for the last four
violations (3.2 minutes of CPU) was not needed. The area was nearly
unchanged (279.1 against 279.5 square microns). The hold slack differs with
the placement and is not claimed as a fix. The setting has not been tried on
``slx_red`` and is not in ``syn/config.mk``.

=================  =====  ======================  =========  ==========  =============  ============
Run                Cells  Violations per pass     Route CPU  Route peak  Setup WC (ps)  Hold BC (ps)
=================  =====  ======================  =========  ==========  =============  ============
As committed       2,152  493, 73, 25, 4, 4, 0    10.6 min   3.2 GB      +27.5          -1.1
Cells not used     2,176  483, 27, 14, 0          6.5 min    1.2 GB      +34.3          +2.5
=================  =====  ======================  =========  ==========  =============  ============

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

We traced the X into the core on small netlists from the same synthesis
script: ``slx_red_bezout`` at W = 8 with the parameters of y (``syn/synth.sh
slx_red_bezout rtl/common.f rtl/core.f W=8 Minus=0 Primary=0 InitOne=0``,
787 cells) and ``slx_red`` at W = 8 flattened (``SYNTH_UNITS=""``, 5,440
cells). With every flop, constant and partner input at X and only the init
line selected, the sum vector of y is still all X after the clock, while its
carry vector becomes zero. In the flattened ``slx_red``, a clear, a constant
load and the init leave the sum vectors of all four Bezout variables X, and
with them the top two bits of a and b and both zero flags, which is how the
X reaches the control. An evaluation of the netlist that is exact for each
cell (every X input tried at 0 and 1 against the Liberty function) gives the
same X as the Icarus models, so no cell model is pessimistic. The X comes
from the structure that synthesis builds:

- The shift-by-3 lines for k = -2 and k = +2 (select lines 8 and 12) read the
  same tree bit in opposite polarity, because a negative multiple enters its
  tree inverted. At bit 5 of the trees of y this bit is
  z = s[5] ^ c[5] ^ b0[4], with s and c the state of y.
- Synthesis shares z between the two lines and builds ``sel[8] & !z |
  sel[12] & z`` as an ``OA21x2_ASAP7_75t_R`` (instance ``_1253_``, with
  ``A1 = sel_i[8]``, ``A2 = z`` from an ``XNOR2x2`` and ``B`` from a
  ``NAND2x1`` of ``!sel_i[12]`` and z). The data bit z has become the select
  of a mux between two select lines.
- With both lines at 0 this cell computes z & !z. That is 0 for either value
  of z but X in three-valued simulation. It is the first cell at which the X
  passes a known select. The other nets that are X but constant start at
  ``AO221x1`` and ``OA21x2`` cells of the same kind.

The RTL reads only the selected line, because each candidate is ANDed with
its own select bit and the init and clear candidates are constants. No
register that the job start leaves unloaded reaches the next state, so the
RTL is not changed and the gate-level run keeps its two random power-up
states. A run from X would need reset state flops in ``slx_red``, which the
datapath avoids, or a netlist that keeps the select gates apart.

Weaknesses and open points
--------------------------

- The mutant proofs stop at a wall-clock timeout of 900 s. On a machine
  loaded far past its cores, the m22 miter once reached it after 31 s of
  CPU, and ``mutant_proof_m22`` then fails. The miter now makes resets and
  clears rare in the prover's random simulation and runs ``lcorr`` ahead of
  ``scorr``. ``taskset -c 0 scripts/mutant_proofs.sh m22`` took 37 s of CPU
  in each of two runs (127 s and 167 s wall-clock on a shared core), against
  118 s of CPU (440 s) before, and about 20 s of the 37 s is the Yosys front
  end. A machine that leaves
  the proof less than a twenty-fifth of a core can still reach the limit.

- The job parity turns every upset of the held job token into FAULT, also in
  fields that are no longer read, so some jobs that would have completed
  correctly end as FAULT.
- The control checks of ``slx_ctl`` rerun a job for every upset of the op
  register or delta during its run, also for one that would have left the
  result unchanged.
- The token check of ``slx_cpl`` covers the job token of a result. An upset
  of the status, flags or iteration count of a result while it is offered is
  not reported.
- An aborted secret job is handed over ``Z_core`` cycles after the core
  stops it (up to 8 + 66 cycles at W = 2,048), because the zeroization comes
  first.
- The port fold adds a path from the address register of the CPA through the
  weight rotation to the port residue registers. In ``slx_top`` at W = 128 it
  meets the clock with +747.8 ps (``make synth``). Its comparison into
  ``port_ok_o`` failed and has been pipelined, as described under timing.
- The debug halt adds three flops to ``slx_ctl`` (the update-aligned zero
  flag) and a mux level on the path from the zero flag to the next select.
  An upset of these flops in the cycle that the zero is reached changes
  the number of lag updates, which gives a different but valid Bezout pair
  that the checker does not report. The termination and zero-detect proofs
  pass with them (``scripts/formal.sh termination zero``). They are in the
  upset table of ``make faults``. One point of seed 1 landed on them
  (``ctl.zero_before_q`` at W = 64), and it was masked. The debug readout
  (``slx_dbg``) alone at W = 1,024 synthesizes to 10,346 cells with a worst
  slack of +622 ps before placement (``syn/synth.sh slx_dbg rtl/common.f
  rtl/core.f W=1024``). The load it adds to the state flops has been timed
  only at W = 128, inside ``slx_top``.
- ``key_stale`` presents a word for an ended request in the cycle that the
  request's result packet ends, and the key manager model keeps taking
  requests while that word waits. With seeds 1 to 5, at one and two cores,
  the engine took every such word (16 and 32 per run) in the cycle it was
  presented, so no word waited while an ID was issued again. The case of a
  word held back by a low ``key_in_ready_o`` at that moment has not been
  reached at the ports.
- The debug window answers only for a core halted in ITER, so it cannot
  show the registers of an idle core after a secret job. ``zeroize`` reads
  them by hierarchy instead (see the failing checks above), and through the
  window it checks only that every data read of that core is refused with
  zero data.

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
  run by hand with seeds 1 to 12 and passes. The W = 64 list was run with
  seeds 2 to 5 at one and two cores (``TOP_SEED=N scripts/top_tests.sh
  c1_w64 c2_w64``), and every test that passes with seed 1 passed. The W =
  256 list and the other builds were not run with other seeds. The testbench
  forces the reset synchronizer high before the reset falls, because a flop
  whose reset net starts low sees no falling edge in simulation and kept its
  random state until the first clock, which failed ``smoke`` with seeds 2, 3,
  6 and 7.
- ``irq``, ``irq_race`` and ``reorder`` check every edge of ``irq_o``
  against the interrupt timing table of the interface specification, to the
  cycle. The COAL_TIMEOUT write that meets a running timer, the COAL_COUNT
  write compared at the next record and the timer that wraps while
  COAL_TIMEOUT is 0 are not exercised at the top level.
- No top test yet presents a key word for an ended request that is still
  waiting when its ID is freed, or a halt write that meets a secret dispatch.
  ``unit_key`` and ``unit_ring`` cover both.
- The key ID guard compares ``key_in_id_i`` with the free IDs in the cycle of
  issue, so an input port reaches the request issue logic through a 4-to-16
  decode and the free-ID search. ``slx_key`` alone with one core and eight
  contexts (``syn/synth.sh slx_key rtl/top.f NUM_CORES=1 NUM_CTX=8``, 2,525
  cells) meets the clock with +318.0 ps from ``key_in_id_i`` to the grant ID
  and +143.7 ps on its worst path, from ``key_in_valid_i`` to the stage
  grant. Both are port-to-port paths under the 30% input and output delays.
- A key manager that breaks the key port rules can still have a word taken
  as a word of another request with the same ID. This happens to a word
  presented while its request waits on ``key_req`` unaccepted, or to a new
  word for a request whose result packet has been sent. The engine cannot
  tell such a word apart.
- ``reorder`` shows that records wait for an older job on the other core, but
  which core takes which job is not observed at the ports, and the test only
  counts short results written before the long job's record.
- A key word that arrives in the same cycle as its request's handshake is
  dropped, because the request opens at the end of that cycle. The key
  manager must answer from the next cycle on.
- The ID pool is sized for four IDs per core (two staging slots and two
  result slots). A change that lets a core hold more secret jobs at once
  must grow the ID field, which ``slx_key`` checks at elaboration. The
  packet of an ABORTED secret job keeps its ID after the job has left the
  core and its record has been posted, so while the key result stream is
  stalled a new secret request can wait for a free ID.
- No top test stalls the key result stream on one context's packet while
  another context aborts. ``unit_cpl`` holds the key port's ready low while
  every context aborts and checks that every record is still posted and
  every packet follows once the stall ends. Its stand-in cores produce
  secret jobs that end ABORTED in that phase. A job that waits in
  ``slx_seq`` for a result slot ends as ABORTED when its context aborts,
  which the core tests check with the slot held closed, but no top test
  fills both slots of a core with stalled packets of another context.
- The cycle count of a constant-time secret job includes the key manager's
  answer and the key result stream's backpressure, so it is fixed only for a
  key manager of fixed timing.
- ``duplicates`` still lists same-shape runs in port lists, instance
  connections and testbench signal declarations. They were left as they are.
