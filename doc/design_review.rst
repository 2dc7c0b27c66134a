Design review
=============

These faults were found in the architecture plan before design work, by
working concrete cases through it from the requirements and the plan alone
(operations that meet on the same state, full queues, errors and resets in
mid-operation). A second pass over the plan added the key-port and abort
cases at the end of the table. Rows 24 to 30 come from working the same
kind of cases through the key result timeout, against its RTL change and
the interface specification. Each row gives the failing case, its
severity, the fix and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Cover
   * - 1
     - XGCD(2, 255) at W = 8 forms y + 4*255 = 1020 before the shift, which
       wraps in a W + 3 bit pair, so a valid job fails the identity.
     - high
     - Bezout pairs are W + 4 bits, and the 5*b0 and 5*a0 bounds are stated
       in the algorithm note.
     - Model bound checks (``model_unit``), core runs
       ``core_exhaustive_W8_*`` and ``core_corners_W8_*`` with XGCD(2, 255)
       (``make test``), invariant proof (``make formal``).
   * - 2
     - XGCD(3, 4) swaps the operands in staging, and without the swap-back
       b_a and b_b come out exchanged. INV(3 mod 8) returns 7.
     - high
     - A swap bit travels with the job. POST 2 writes the lanes in swapped
       order, POST 3 normalizes the coefficient of the value being inverted,
       and the checker pairs the core's operands with the core's
       coefficients.
     - Core runs ``core_corners_W*`` and top test ``finding2`` at W = 64
       and 256 (``make test``).
   * - 3
     - A secret INV of k = 0 or with gcd(k, n) = 3 wrote ZERO_OPERAND or
       NOT_INVERTIBLE and a data-dependent iteration count to memory.
     - medium
     - A secret record carries only DONE, KEY_ERROR, ABORTED or FAULT and a
       zero count. The operand status goes on the key result stream only.
     - Top test ``key_basic`` at W = 64 and 256 (secret INV with k = 0 and with
       gcd(k, n) = 3, record and key result stream both checked) and the
       secrecy watch of every top test (``make test``). ``unit_cpl`` checks
       secret records and the status on the key stream, and
       ``SecretRecordClean`` in ``slx_cpl`` asserts it on every record.
   * - 4
     - Context A's long constant-time job followed by twelve invalid
       descriptors filled a shared reorder table, and context B stopped.
     - medium
     - A per-context credit of J jobs, reserved before fetch, and reorder
       storage of J records per context. Invalid descriptors take a credit.
     - Top test ``finding4`` at W = 256 and the ``credits`` case of
       ``unit_ring`` (``make test``).
   * - 5
     - A constant-time job with a zero operand ran on substitute operands
       while the checker used the received ones, so it reran and ended as
       FAULT with a data-dependent cycle count.
     - high
     - The checker uses the operands the core used, and an operand-value
       status never causes a rerun.
     - Core runs ``core_*_ct`` (``+CT=1``, operand errors included) and top
       tests ``ct_compare`` and ``key_ct`` (secret jobs with zero operands)
       at W = 64 and 256 (``make test``).
   * - 6
     - After a reset in mid secret job the old secret stayed in the core and
       the RAMs, and a cut key stream put later secret jobs out of step.
     - high
     - A clearing sweep after reset before any dispatch or debug access. The
       AXI and key-port partners must be reset with the engine.
     - Top tests ``reset_traffic`` (reset in mid traffic, access in the first
       cycles after reset) and ``key_reset_sweep`` (reset with the key stream
       cut and in the reduction, debug readout and a secret job after it), and
       core runs ``core_*_resets`` (``make test``). The staging and result
       slot sweeps are asserted (``SweepCleared``) and checked by
       ``unit_stage`` and ``unit_cpl``.
   * - 7
     - A halted core was given a secret job, after which debug access was
       refused and both contexts stopped.
     - medium
     - Halt and step act only while debug is permitted, the core resumes
       when permission drops, no secret job is staged on a halted core, and
       abort wins over halt.
     - Core runs ``core_*_halt`` (halts, steps and readouts with aborts) and
       top tests ``debug_permission`` (every core halted while three contexts
       submit, strap dropped, abort of a job on a halted core, lock set while
       halted) and ``debug_secret`` (a secret job submitted with every core
       halted), ``make test``. The top test ``key_debug`` checks the secret
       term of the permission.
   * - 8
     - The target campaigns at W = 1,024 do not fit the ten-minute test run.
     - medium
     - ``make perf`` and ``make faults`` run them on a core harness, sharded
       by seed. ``make test`` runs the builds above W = 256 on a short list
       of tests with fewer jobs, and runs the fast-mode set, the sustained
       load and the W = 64 upset campaign as checks that fail on a miss. The
       upset campaign at W = 1,024 runs only in ``make faults``.
     - ``perf_fast_w1024``, ``perf_load_w1024_c2`` and ``faults_w64`` in
       ``make test``, ``make perf`` and ``make faults``.
   * - 9
     - An upset of the zero flag or the constant-time counter ends the run
       early with a result that still passes the identity.
     - medium
     - The zero detect is recomputed at POST entry, and the zero flag and the
       iteration counter are kept in two compared copies.
     - ``make faults`` samples the zero flags, iteration counters and delta
       by name as well as every core flop uniformly. The compared copies
       were made independent after the first campaign.
   * - 10
     - Seeded random sets peak near 1.14*w and cannot set the constant-time
       bound.
     - medium
     - N_ct(w) comes from exhaustive runs at small widths and an adversarial
       search, with its margin stated.
     - ``make nct``.
   * - 11
     - With three secret jobs waiting on the key port, a missing last on
       job A's final word lets C's words be taken as B's, so B completes
       with C's secret.
     - high
     - Every key request carries an ID that each operand word returns.
       Words are routed by ID, and a word count that disagrees with last
       ends only that job with KEY_ERROR.
     - Top tests ``key_framing`` at W = 64 and 256 and ``key_dropped`` (``make
       test``). ``unit_key`` (early and missing last, error words, interleaved
       requests, late words after an ID is reused).
   * - 12
     - A key manager that accepts requests and sends no words lets one
       context's secret jobs take every staging slot, and abort cannot free
       them.
     - high
     - A per-request timeout (KEY_TIMEOUT). Timeout or abort ends the job,
       frees its slot and drops late words by ID.
     - Top tests ``key_timeout`` at W = 64 and ``key_abort`` at W = 64 and 256
       (``make test``). ``unit_key`` (a silent key manager, withdrawn requests,
       aborts of open and unaccepted requests).
   * - 13
     - Sixteen posted jobs, eight fetched, then an abort. If fetch later
       resumes at the old head, cancelled descriptors run into buffers that
       software has reused.
     - high
     - A finished abort moves the submission head to the tail. Skipped
       descriptors get no record, and doorbells are refused while the
       abort runs.
     - Top test ``abort`` (skipped descriptors never read) and the abort
       cases of ``unit_ring`` (``make test``).
   * - 14
     - Two secret jobs on one handle finish on two cores, or one of them is
       aborted, and the key manager cannot tell which result is which.
     - medium
     - The request ID is carried on the result stream, and every accepted
       request gets exactly one result packet, status only when the job
       failed.
     - Top test ``key_result_id`` (``make test``). ``unit_key`` (one packet per
       accepted request, with its ID, and none for a withdrawn one) and
       ``unit_cpl`` (packet length and data per outcome).
   * - 15
     - Context A is aborted with one job staged behind a constant-time job of
       context B. The staged job waits until B's job ends, then runs after
       software has restarted A, which gives a second record and a write
       into a buffer that A has reused.
     - high
     - A staged job of an aborting context that its core has not taken ends
       at once through the cancel path of the stage to the ring's error path.
       Its slot is marked dead, cleared if secret, freed, and never loaded
       into the core.
     - Top test ``abort_blocked`` and the ``unit_ring`` case
       ``abort_blocked`` (cancel of a staged job behind long jobs of
       another context, restart before they end).
   * - 16
     - A secret result packet of the aborting context is stalled on the key
       result stream, and the abort bound has no term for the key manager.
     - medium
     - An abort never cuts a started packet, and a record of an aborting
       context waits for no packet. An ABORTED result takes no result slot,
       and a secret slot of an aborting context posts its record ahead of
       its packet, so the bound needs no key term. A job that waits in its
       core for a result slot, which such packets can fill, ends as ABORTED.
     - Top test ``abort_key`` and the core abort runs with the result
       slot held closed (``core_*_abort``).
   * - 17
     - An abort of A waits behind descriptors of B fetched before A's own,
       and A's records wait behind B's result writes in the DMA, so the
       old bound, counted from the dispatch of B's descriptors, had no
       limit while B's jobs ran.
     - high
     - The fetch buffer sends entries of an aborting context to the error
       path at once, ahead of older entries of other contexts. The bound is
       counted from the abort write and counts the writes queued ahead of
       the records as ``k*L``.
     - Top test ``abort_blocked`` and the ``unit_ring`` case
       ``abort_blocked``, AbortEnds in ``order_abort`` with the core never
       ready (``make formal``).
   * - 18
     - Every core is halted by debug and a job of B sits in a halted core's
       stage, or at the head of the fetch order, and jobs of other contexts
       wait on it.
     - high
     - A halted core counts as full for every job, so no job is dispatched
       into it. Dispatch takes the oldest entry that some core can take.
     - Top test ``abort_halted`` and the ``unit_ring`` case
       ``abort_halted`` (abort during a full halt, and every context
       completing on the one core left running).
   * - 19
     - A DBG_CTRL write sets a halt bit in the cycle in which the ring
       assigns a secret job to that core.
     - medium
     - The halt being written already counts as set for the ring's pick, and
       the write is refused if a secret job was assigned a cycle earlier.
     - Top test ``abort_halted`` and the ``unit_ring`` case
       ``halt_against_secret``, which sees both orders.

Faults found in the design
--------------------------

These faults were found after design work began, by the upset campaign, the
zeroize test, a reading of the completion path for the abort bound, the
whole-engine synthesis, and top-level tests and readings of the register
and staging paths. They
did not come from the design review, and they are kept here with the same
columns.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Cover
   * - 20
     - An upset of the held result token in the cycle of the ``res_done``
       transfer is not reported, because ``slx_seq`` checked the token's
       parity a cycle late. A wrong context or slot then reaches
       ``slx_cpl``.
     - high
     - The parity and a copy of the route (context, sequence number, secret
       flag and key ID) travel with the result. ``slx_cpl`` checks the
       parity in the cycle after the take and ends a failing job as FAULT
       in the slot that the route names.
     - ``unit_cpl`` (one result in 25 with a flipped token bit), the
       directed transfer-cycle points of ``make faults``.
   * - 21
     - In-order records of other contexts, arriving at the rate that the
       post FIFO drains, take its last place by the bypass in every cycle,
       and a stored record, an aborting context's included, waits without
       a bound.
     - high
     - An in-order record bypasses the storage only while no stored record
       is ready. A ready stored record is read within ``NX`` cycles with a
       place in the post FIFO.
     - ``unit_cpl`` reorder wait cases, top test ``abort_flood``, the
       ``credit4`` task of ``order_cpl`` (``make formal-ci``).
   * - 22
     - After a secret job, the update-aligned zero flags of ``slx_ctl``
       still tell whether the reduction had reached zero, because only
       ``CMD_INIT`` cleared them.
     - medium
     - ``CMD_CLEAR`` clears them as well, and the ``Zeroized`` assertion of
       ``slx_ctl`` lists them.
     - Top test ``zeroize`` (hierarchical read of the core registers after
       each kind of secret job).
   * - 23
     - An upset of the load word counter of ``slx_seq`` past the last word
       leaves the core in LOAD for ever, because the CPA never finishes PRE
       and no watchdog covers LOAD.
     - high
     - A counter past the last word and the CPA drain fails the load, and
       the job reruns.
     - ``make faults`` (point on ``seq.pc_q`` in SQ_LOAD).
   * - 24
     - A packet cut at its deadline frees its ID with no port event that
       tells the key manager to stop, so late operand words of the cut
       request, presented after the ID is issued again, are taken as words
       of the new request, which can belong to another context. With
       KEY_TIMEOUT = 0 no word of the packet was offered at all.
     - high
     - The first word of a packet is offered for at least one cycle
       (``d = f + max(KEY_TIMEOUT, 1)``), and the key manager must present
       no new word for a request from cycle ``d`` of its cut packet. Words
       already presented are dropped by the existing open and issue checks.
     - ``key_out_edge`` (ID reuse after a cut, KEY_TIMEOUT = 0), ``unit_key``
       timeout cases, the ``key_out`` proof (``make formal-ci``).
   * - 25
     - The specification said the key manager sees a cut as valid falling
       while ready is low. With ready high and a packet longer than
       KEY_TIMEOUT words, valid falls while ready is high.
     - medium
     - The cut is described as valid low after the first word and before
       the final word is taken, whatever ready is.
     - ``key_out_edge``, ``key_out_stuck_mid``.
   * - 26
     - Older sentences of the specification (one packet per request sent
       exactly once, the ID returned at the final handshake, records of an
       aborting context waiting for no packet) contradicted the cut.
     - medium
     - Each names the abandoned packet as the exception.
     - Specification text, ``key_out_abort``.
   * - 27
     - A record of an aborting context taken for posting in the cycle of
       the packet end carried DONE for a cut packet.
     - low
     - From the cycle after the first discarded word, the slot posts only
       after the clearing. A record taken before that keeps DONE, which the
       specification allows for an aborting context.
     - ``key_out_abort``, ``unit_cpl`` drop cases.
   * - 28
     - A cut packet turned a FAULT record into KEY_ERROR, so FAULTS missed
       the upset.
     - low
     - Only DONE becomes KEY_ERROR.
     - ``unit_cpl`` drop cases.
   * - 29
     - While a cut packet is discarded, its result words still appeared on
       ``key_out_data_o`` with valid low.
     - low
     - ``key_out_data_o`` reads zero from the deadline.
     - The ``key_out`` proof and its bound properties.
   * - 30
     - The bound on a core's wait for a result slot behind a stalled key
       result stream, recomputed from the packet arbitration, gives a
       packet end at most ``T + P + 4`` cycles after the previous one, and
       the post arbitration after the clearing can take ``2*(NC - 1)``
       cycles more than its term.
     - none
     - The bound holds as stated, because the per-packet term has 2 cycles
       to spare for each of the ``2*NC`` packets.
     - ``key_out_stuck``, ``key_out_stuck_mid``.
   * - 31
     - An upset of the operand substitute flag of ``slx_seq`` in ITER of a
       constant-time INV with valid operands turns the job into a
       substituted one. Its zero result passes the port check, and the job
       ends DONE with a wrong inverse.
     - high
     - The flag is kept in two copies, set only at dispatch and from the
       held job on a rerun, and compared at POST and in every pass.
     - ``make faults`` at W = 64, which drew the failing point, with
       ``seq.substitute2_q`` in the upset table.
   * - 32
     - The whole engine at W = 1,024 under the lighter mapping missed the
       clock by 35.5 ps from the substitute flag and the common power
       through the mod-61 reduction of the first SUM word's weight into
       the residues of ``slx_chk``.
     - medium
     - The weight is registered in ``slx_seq_decode``. Its inputs are fixed
       from dispatch, so the pass schedule is unchanged.
     - ``make synth`` (``synth_top_w1024_c2_fast``), ``make perf``.
   * - 33
     - A job whose A read ends in SLVERR is offered to the core, and an
       aborted staged job is cancelled, while its other operand read is
       still queued or outstanding. Its record is written before the read
       is answered, or before the read reaches AR.
     - high
     - ``slx_stage`` offers a READ_ERROR job and raises a cancel only once
       the slot has no read in flight.
     - Top tests ``read_error_drain`` and ``abort_reads``, the record read
       rule of the memory model in every top test, and the directed cases
       of ``unit_stage``.
   * - 34
     - CQ_HEAD written to a DISABLED context with the value it holds is
       accepted, with no error bit.
     - low
     - The completion-head check has a state term.
     - Top test ``doorbell_disabled``.
   * - 35
     - A malformed SQ_TAIL refused during ABORTING sets no error bit,
       because the doorbell check folds the ACTIVE state into its form.
     - low
     - Form and state are checked apart.
     - Top test ``doorbell_aborting``.
   * - 36
     - A refused pointer write whose check sees ABORTING, with the abort
       ending in the check cycle or the next, puts the context in ERROR,
       because the refusal reaches ``slx_ring`` two cycles later.
     - medium
     - ``slx_regs`` sends the ring no refusal for a check that saw
       ABORTING and sets the error bit from a pulse of its own.
     - Top test ``abort_pointer_race``.
   * - 37
     - The assertion DispSeqOrder of ``slx_ring`` fires on legal input,
       because descriptors of the record path take a completion slot
       without a dispatch.
     - low
     - The assertion checks each dispatch and each record-path entry
       against the oldest open slot of its context.
     - Top tests ``cq_two_bad`` and ``halted_abort``, and the record-path
       cases of ``unit_ring``.
   * - 38
     - Context 0's staged job is aborted with its operand reads outstanding,
       and then context 1's secret job in the other slot of the same stage,
       which has issued no read. Context 1's cancel, and so its abort,
       waited for the last beat of context 0's reads, because a stage sent
       its cancels in the order of the aborts.
     - medium
     - A dead slot's cancel is offered once its own slot has no read in
       flight. Only two slots of one context keep their order, oldest first.
     - ``unit_stage``: the two-context abort case with either slot holding
       the reads, and the bound on the wait of every cancel free to go.
   * - 39
     - After a secret job, the scan results register of ``slx_stage_intake``
       kept the nonzero flag of the job's final key word until the next
       beat, and the range flag when that word had bits above w. The slot's
       own nonzero and range flags and the stream's power and swap were also
       kept.
     - medium
     - Every field of the scan results register returns to zero in a cycle
       without a beat, the slot clears its flags during its clearing, and
       the stream's power and swap return to zero at the end of the stream.
     - ``unit_stage`` check of the scan and stream registers after every
       slot clearing.
   * - 40
     - A secret job with a zero operand, or with bits above w, left
       ZERO_OPERAND or RANGE_ERROR in the operand status of its staging slot
       after the clearing, and the substitution flag of the word stream set
       until the next stream, although neither may outlive the job.
     - medium
     - The slot clears its operand status during its clearing, and the
       substitution flag returns to zero at the end of the stream.
     - ``unit_stage`` check of the operand status and the stream's
       substitution flag after every slot clearing.
