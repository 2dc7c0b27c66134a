Top-level test plan
===================

The top-level testbench (``dv/top``) drives ``slx_top`` through its two bus
ports. It is written in plain SystemVerilog classes and runs under Verilator
with assertions on and with every register and RAM started from random
contents. A key manager model answers the key port, and a request for a job
that is not secret fails the test.

Testbench
---------

- The AXI4 memory is a sparse byte array with a latency drawn per burst
  (150 to 300 cycles by default, fixed for the constant-time test) and random
  ready and valid gaps on all five channels. It answers SLVERR or DECERR on
  chosen beats, by address range, and logs every request and response with its
  cycle.
- The memory checks the master's rules on every burst: INCR, size 4, at most
  16 beats, no 4 KiB crossing, 16-byte alignment, ID 0, cache and prot
  values, all-ones strobes, at most eight bursts outstanding per direction,
  W at most one burst ahead of AW, and stable requests until they are
  accepted.
- The register driver issues AXI4-Lite reads and writes with random gaps and
  returns the response.
- A context model sets up the rings, writes descriptors, rings doorbells,
  polls CQ_TAIL, reads the records and writes CQ_HEAD. Its scoreboard takes
  every record in order and checks the index, tag, status, flags, phase,
  iteration count and the result bytes, and that no byte past the result and
  no result of a failed job is written.
- A bus watcher checks that a record is written only after the write
  responses of its result, never into a slot that software still holds, and
  that CQ_TAIL never passes a record whose response is outstanding.
- The key manager model serves each request from the secret job planned for
  its handle, after a latency drawn per request, with random gaps on the
  operand stream and random stalls on the request and result channels. A
  plan can set the error flag on a chosen word, put ``last`` early or leave
  it off, stop after some words or send nothing. Further words can be sent
  with unknown IDs or with the ID of a closed request, and the model counts
  every word the engine must drop. No request is taken while such a word is
  on the stream, so it can never meet a reused ID. The model is reset with
  the engine, as the specification requires of the integration.
- The model checks each result packet against the reference model by ID:
  status, length and every word. It also checks that an ID is not issued
  again before the second cycle after its packet ended, that every accepted
  request gets exactly one packet, that requests and result words stay
  stable until accepted, and that a request is withdrawn only during an
  abort or after ``KEY_TIMEOUT``.
- A secret job's descriptor points at decoy operand buffers and a filled
  result area. The scoreboard fails the job if any of them is read or
  written, and expects a record with the secret flag and zero iterations.
- A secrecy watch runs in every test. It holds the operand words of every
  secret job of the run, before and after the strip and swap, and the words
  of its expected result. Every AXI write beat is compared with them at each
  32-bit offset, and every register read with each of their 32-bit halves.
  Words with fewer than 12 or more than 52 bits set (halves below 6 or above
  26) are left out, because values such as 1 or all ones occur in any
  traffic.
- The top module checks that no ready or valid output is high during reset or
  in the first cycle after ``rst_ni`` rises, and that RREADY and BREADY stay
  high afterwards.
- Every build binds the ordering properties of ``slx_ring`` and
  ``slx_cpl_reorder`` (PopInOrder, PopReserved, AbortEnds, OutAccepted,
  OutInOrder and StoredPosted, listed under Ordering proofs), so they run in
  every top-level test. AbortEnds takes the bound given under Abort bound.
- The memory model checks every record when its AW is presented. No read of
  the job's A or B buffer may still be open, and none may be accepted later.
  A buffer becomes available again when a later job that uses it is
  submitted.
- The interrupt model of ``irq`` applies the coalescing rule of the
  interface specification to the record write responses seen on the bus.
  Every enabled event must raise ``irq_o`` in exactly the cycle that the
  specification gives for it, counted from the B handshake of the record
  (or of the first unreported record, for the timer) or from the AXI4-Lite
  write handshake, and every rise must belong to an event. A handler reads
  IRQ_STATUS, clears the enabled bits and expects ``irq_o`` to fall in
  exactly the cycle after the write is performed, which is also the cycle in
  which ``s_axil_bvalid_o`` rises. In ``reorder`` the single rise of
  ``irq_o`` must come exactly three cycles after the B handshake of the last
  record of context 0.

Expected values come from the Python reference model. ``dv/top/top_vectors.py``
writes the job set of a test as a vector file before the run and checks every
line against ``math.gcd``, ``pow(x, -1, m)`` and the Bezout identity in exact
integers. Descriptor checks are predicted by the testbench from the
specification. Every test ends with ``TEST name PASS`` or ``TEST name FAIL``
and the first error, and a watchdog fails a test that hangs. A failed
assertion prints an error line, which fails the check, and the run goes on
to its end so that its coverage data is still written.

Tests and cover points
----------------------

=================================================  ==================  ==========================================================
Feature or rule                                    Test                Cover point
=================================================  ==================  ==========================================================
Job flow from doorbell to record                   smoke               XGCD and INV, fast and constant-time
Register map, reset values, refused accesses       regs                unmapped, RO, partial strobe, misaligned base, lock
Register writes with AW and W apart                regs_order          W up to 6 ahead, AW up to 5 ahead, B held with the next
                                                                       write offered, read-back of the context and its neighbour,
                                                                       past NUM_CTX, partial strobes, debug window, a refused
                                                                       pointer then another context, clear with AW 6 ahead, lock
Corner operands                                    directed            a0 = b0, a0 = 1, all ones, power of two up to 2^(w-1)
Random jobs over contexts with stalls              random_jobs         4 contexts, mixed ring sizes and weights, 48 jobs
Zero operands, bits above w, both even             bad_operands        each in both modes and opcodes, RANGE_ERROR over zero
Descriptor checks and their order                  bad_desc            every field of the table, four precedence pairs
Operand and descriptor read errors                 read_errors         first, middle and last beat, SLVERR and DECERR
Result and record write errors                     write_errors        first and last beat, record error enters ERROR
Record write answered with DECERR                  record_decerr       ERROR, error interrupt, CQ_TAIL past the slot
Doorbell and completion-head rules                 bad_doorbell        out of range, backwards, past S, full ring, in flight
Full completion ring stalls only its context       cq_full             Sc = 2 full while another context completes 10 jobs
Submission ring of two entries                     ring_two            S = 2 over several laps, full ring on one doorbell
Abort with jobs in the core and staged             abort               one running, one staged, unfetched queue skipped
Abort of an idle context                           abort_idle          fresh, after jobs and in ERROR, no access, runs again
Reset in traffic and access right after            reset_traffic       two rounds, write and read in the first cycle after
Swap of an even b0 undone (review finding 2)       finding2            XGCD(3,4), XGCD(3,8), INV(3 mod 8), random even b0
Shared storage does not stall others (finding 4)   finding4            long constant-time job and 12 invalid descriptors
Constant-time cycles and AXI sequence              ct_compare          zero, not invertible, bits above w, power of two
Sustained load, core occupancy                     sustained           8 contexts x 16 jobs, W = 1,024, two cores
Debug window permission and halt bit               debug_regs          strap set, halt bit read back, refused under lock
Secret jobs, operands and records (finding 3)      key_basic           XGCD and INV, both modes, zero, both even, above w,
                                                                       gcd(k, n) = 3, ignored buffer fields, bad secret opcode
Framing errors routed by ID (finding 11)           key_framing         missing last, early last, error word, unknown IDs,
                                                                       three requests open
Dropped words and KEY_DROPPED                      key_dropped         unknown IDs, words after a fault, late words
Request timeout (finding 12)                       key_timeout         every slot silent, partial stream, slow but in time,
                                                                       request never taken and withdrawn
Abort of secret jobs (finding 12)                  key_abort           waiting on words, one in a core and one staged
Key request withdrawn by an abort                  key_withdraw        ready held low, no result packet, record ABORTED
Result packet IDs on one handle (finding 14)       key_result_id       one aborted, both running
Reset in a secret job (finding 6)                  key_reset_sweep     stream cut, reduction cut, state read after reset
SLVERR beside a secret job                         key_slverr          last beat of A and of B while the secret job runs
Secret constant-time timing (finding 5)            key_ct              zero, not invertible, both even, above w, all ones
Debug permission with secret jobs (finding 7)      key_debug           every slot secret, halt then a secret job
Stale key word on a reissued ID                    key_stale           timeout and abort, word in the packet's last cycle
Halt against secret dispatch                       key_halt_race       halt offset swept over doorbell to key request
Stale word waiting across the freed ID             key_stale_wait      timeout and abort, word presented with ready low
Stale word held back by key_in_ready_o             key_stale_held      timeout and abort, word in the packet's last cycle
Halt performed at the secret dispatch cycle        key_halt_cycle      others halted, others free, refused halt
Abort beside a stalled key result stream           key_abort_held      one packet held, both result slots of a core held
Result slots of a core at the ports                result_slots        W held, two secret results held, older first per exit
Stale word against a request that needs its ID     key_stale_reuse     all IDs held on a stalled result stream, one freed a round
Key words and request at the timeout deadline      key_timeout_edge    final word and last two words from -5 to +3 cycles, request
                                                                       taken -2 to 0 cycles from the deadline, withdrawn after it
Result packets cut while key_out is stuck          key_out_stuck       both slots of every core secret, public jobs of two
                                                                       contexts behind, slot wait bound, cleared banks read zero,
                                                                       and in key_out_stuck_mid after three words of a packet
Abort beside a packet cut at its deadline          key_out_abort       abort within its bound, packet cut at f + KEY_TIMEOUT,
                                                                       ABORTED and other-context packets cut behind it
Final result word at the result deadline           key_out_edge        final word from d - 4 to d + 6 for 1, 2 and 6 word packets
                                                                       and a ct status packet, ID reissued at d + n + 1 with all
                                                                       IDs held, KEY_TIMEOUT 0 and 1, zero data while discarded
Constant-time counts beside cut packets            key_out_ct          ct XGCD and INV, no cuts against two cuts before each job
                                                                       and cuts while every second job runs, FAULTS, RERUNS
Zeroization after secret jobs                      zeroize             DONE, zero operand, not invertible, key error, aborted
                                                                       staged and in the core, beside a halted public job
Scan and stream flags after a secret slot clears   zeroize_scan        w = 100 alone and with its final word above w, aborted
                                                                       staged behind a running job and before its final word
Interrupt coalescing by count and timeout          irq                 count 0 and 1, timeout 0, count first, timer first,
                                                                       every irq_o edge to the cycle
Interrupt flag, mask, W1C and error bit            irq                 flag restarts the count, rejected job counts, mask, error
IRQ_STATUS clear against a completion event        irq_race            response 20 cycles before to 3 after the clear, enabled
                                                                       and masked, meeting offset from the irq_o delays
COAL_TIMEOUT write against a running timer         irq_timeout         shortened below and above the elapsed time, lengthened,
                                                                       both terms equal and one cycle apart
COAL_TIMEOUT edits at the expiry and to 0          irq_timeout_edit    0 early, mid lap and at the expiry, resumed after a wrap,
                                                                       lengthened and shortened one cycle before, in and after
COAL_COUNT write against pending records           irq_count           lowered below, to and to 0, raised, write -3 to +4 cycles
                                                                       from a record response
Coalescing timer wrapped under COAL_TIMEOUT 0      irq_wrap            write before the wrap and 600 cycles into the next lap
Records of one context reordered across cores      reorder             long constant-time job, short jobs on the other core
Abort behind another context's running jobs        abort_blocked       one job staged, one fetched, other writes in flight, restart
Abort with the key port paused or held             abort_key           operand words paused, own packet held, other packet held
Abort with every core halted                       abort_halted        secret job at the head, one of two cores halted
Abort beside other contexts' in-order records      abort_flood         records stored behind a halted job, W stalled 95%
Errors while a context aborts                      abort_error         refused CQ_HEAD, record SLVERR, fetches in flight
Fetch share of the context weights                 weights             every context backlogged, weights 0 to 4
No operand read after a READ_ERROR record          read_error_drain    SLVERR on the first beat of A, ten jobs, AR ready 2 to 20%
No operand read after an ABORTED record            abort_reads         eight aborts with reads queued and open, latency 100 to 150
Pointer writes to a DISABLED context               doorbell_disabled   CQ_HEAD equal to its value, never enabled and disabled later
Malformed doorbell during ABORTING                 doorbell_aborting   SQ_TAIL of 2S, 0xFFFF and past S, well-formed T and T + 1
Record-path descriptors in a ring of two slots     cq_two_bad          one job, two BAD_OPCODE, two jobs, three laps, random traffic
Abort of fetched jobs with every core halted       halted_abort        Sc = 4, four fetched, abort, release, two more, two laps
Abort beside another context's reads in a stage    abort_cross_reads   both slots of core 0, reads answered 1,500 cycles after AR,
                                                                       the readless context's record and ACTIVE within its bound,
                                                                       the other's only after its last R beat, both abort orders
Refused pointer write at the end of an abort       abort_pointer_race  CQ_HEAD 2Sc and SQ_TAIL 2S, check cycle 8 before to 4 after
Pre- and post-processing budget                    pp_budget           20 random pairs with odd b0 and three corners per opcode,
                                                                       fast XGCD and INV, W = 1,024, one job at a time
=================================================  ==================  ==========================================================

The cover points are covergroups in ``dv/top/slx_tb_cover.svh``, with
plain bins and crosses only. They sample the testbench's own view: register
and memory handshakes at the ports, and the records, key result packets,
dropped key words and interrupt events that the scoreboards and models see.
The W = 64 list with two cores, built with ``--coverage-user`` and run with
seed 1, reaches 189 of their 192 bins. The three it misses are an operand
read error on the first or last of several beats and a key result with
RANGE_ERROR. They need operands wider than one word and are left to
``read_errors`` and ``key_basic`` at W = 256.

Abort bound
-----------

The abort tests measure each abort from the edge at which the CTX_CTRL.abort
write has both AW and W accepted. The testbench then reads CTX_STATUS back to
back, and the abort ends at the first read that no longer returns ABORTING.
That read must return ACTIVE, and CTX_CTRL.abort must read 0. The bound
``C + k*L`` is computed from the terms of the interface specification for
the build. The memory model records ``L`` as the longest burst latency of the
run, counted as the specification counts it. No behaviour of the key manager
enters the bound. The bound is checked at the end of the run, when ``L`` is
final, and it fails when a read accepted after the bound still returned
ABORTING. Each abort prints a line ``SLX_ABORT`` with its length and bound.

The same bound holds in every top-level test through the AbortEnds property
of the ring. ``slx_tb_pkg`` holds the one definition of ``C`` and ``k`` for a
build, which the abort tests call and the bind passes to the property as
parameters. The memory model hands ``L`` to the property. The property counts
the cycles in which the ring holds the context in ABORTING and fails as soon
as they exceed ``C + k*L``, with ``L`` as seen so far. Note that it starts a
few cycles after the abort write is accepted and ends before the register
read that sees the new state, so the port-level check above remains the
exact one.

- ``abort_blocked`` fills every core and staging slot of context 1 with
  constant-time jobs of the build width (at most three cores, because the
  fetch buffer holds four descriptors). Job 0 of context 0 is fetched behind
  them, and context 1 then posts one short job per core. When the first long
  job ends, job 0 takes its staging slot behind the next long job and one
  short job of context 1 stays fetched ahead of job 1 of context 0, which is
  then fetched. The abort comes once job 0 is staged and job 1 fetched, and
  the test requires a write burst of context 1 to be in flight at that edge.
  Both jobs must end ABORTED, in order, and job 1 must make no operand or
  result access. Three jobs are then submitted to the restarted context.
  Each must get exactly one record, and the buffers of the aborted jobs must
  see no access after the abort. The records and results of context 1 are
  checked against the model as in every test.
- ``abort_key`` aborts a secret job whose key words stopped halfway. The rest
  of its words arrive after its ABORTED packet and must be dropped and
  counted in KEY_DROPPED.
- In its second part ``abort_key`` holds the key result stream after the
  first word of a secret result of context 0, with a second secret job of
  context 0 waiting for words behind it, and then aborts context 0. The
  stream stays held for 3,000 cycles after the abort write, or until just
  past the bound if the abort has not ended by then. The abort must end
  while the stream is held and before either packet of context 0 has ended,
  so the test fails if the abort waits for its own packets. While the stream is
  still held, one secret job of the restarted context 0 and one of context 1
  must each get a key request. After the release the held packet must
  complete with its real status and full data, and the waiting job must end
  ABORTED with its status-only packet. The key manager model checks that
  each packet comes exactly once and that no ID is issued again before the
  second cycle after its packet ended. The records of the two new jobs must
  follow their own packets.
- Last, ``abort_key`` holds the stream after the first word of a result of
  context 1, and an abort of context 0, whose secret job waits for words,
  must end while the stream is still held. The test does not read the
  staging slot storage, so the clearing of the aborted slots is not checked
  here.
- ``abort_halted`` halts every core, fetches a secret job of context 1 and
  then three jobs of context 0, and aborts context 0. The abort must end
  within the bound while the halt is set, none of the three jobs may be
  staged, and the secret job may send no key request until the halt is
  released. With two or more cores, core 0 is then halted while every
  context of the first four runs a secret job and two short jobs, which must
  all complete with core 0 still halted. A one-core build logs that this
  part is skipped.
- ``abort_flood`` holds job 0 of context 0 on core 0. The other cores are
  halted until the job is staged there, and core 0 is then halted before
  its first update. The rest of the credit of context 0 (``J - 1`` jobs)
  completes behind it, short jobs on the other cores alternating with
  invalid descriptors, or invalid descriptors alone on a one-core build, so
  their records wait in the reorder storage.
  Two more descriptors wait past the credit. Every other context then keeps
  ``J + 8`` jobs posted, invalid descriptors with every ninth a short job
  when the build has a second core, while the memory holds WREADY low in
  95% of cycles and AWREADY low in 20%. Context 0 is aborted once eight
  write bursts are open. Job 0 must end ABORTED and the stored records keep
  their real status. The two descriptors past the credit get no record and
  are never read, and SQ_HEAD must read SQ_TAIL. Context 0 then runs one
  short job and one invalid descriptor.
- The feed of ``abort_flood`` stops when the abort ends. If the abort is
  starved, the feed stops once the write bursts answered after the abort
  write pass one and a half times the write terms of ``k``, so the abort
  still ends and the test fails on the count below. Besides the bound, the
  test counts the write bursts answered between the abort write and the
  response of the last record of context 0. Writes are answered in order,
  so these are the bursts that the record waited behind, and they must not
  exceed the write terms of ``k``, ``16*BR + (2*NC + 4 + J*NX)*(BR + 1)``.
  This check does not depend on ``L``. A line ``SLX_ABORT_FLOOD`` gives
  the count, and the note before it gives how many of these bursts were
  records of other contexts, how many came before the first record of
  context 0 and the longest run of them between two of its records.
- Records 1 to ``J - 1`` of context 0 are all in the reorder storage before
  the abort, so ``abort_flood`` fails if more than ``NX - 1`` records of
  other contexts are written between two records of context 0. It also
  counts the edges, from the start of the feed until the abort ends, at
  which an in-order record reaches the reorder storage with one post FIFO
  place left while a stored record is ready, and those with the ready
  record of context 0. These are the edges at which a bypass could take
  the last place. The counts are only reported, because the top level
  cannot place an arrival on a given edge.
- ``weights`` gives context ``c`` weight ``(3*c + 1) mod 5``, so weight 0
  (counted as 1) is included, posts ``3*w_c + 8`` short jobs to each context
  and rings the doorbells in turn. It counts descriptor fetches per context
  on AR. From one round of ``sum(w)`` fetches after the last doorbell until
  the first context has fetched all it posted, every stretch of ``N``
  consecutive fetches must give each context ``n_c`` fetches with
  ``|n_c - N*w_c/sum(w)| < w_c``.

In the coalescing tests the register port is otherwise idle and the memory
holds the response of the deciding record, so that a register write and a
record response can be placed on chosen edges. Every trial must end with
exactly one rise of ``irq_o``, in the cycle that the interface specification
gives. IRQ_STATUS is read once per trial, with its AR handshake in the cycle
before the rise (it must read 0) or in the cycle of the rise (it must read
1), because a read returns the value of the cycle after its handshake. Most
cases run twice, once with each read.

- ``irq_timeout`` starts the timer of context 0 with one record under
  COAL_COUNT 255 and writes COAL_TIMEOUT while it runs. The rise must come in
  the later of ``t + C + 3`` with the new value and ``w + 4``. A timeout of
  3,000 is shortened to 100 after 400 cycles and to 400 after 100, 300 is
  lengthened to 900 after 100, and 202 to 700 after 200. Writes of 300, 301
  and 302 after 300 cycles put the two terms one cycle apart, equal, and one
  cycle apart the other way.
- ``irq_timeout_edit`` starts the same timer under a timeout of 600, which
  passes in cycle ``t + 600``. COAL_TIMEOUT is written 0 after 10, 300 and
  599 cycles and later set to a nonzero value. No event may come at the old
  expiry, and the nonzero write must raise ``irq_o`` by the same rule with
  ``t`` still the first record's response, also when it is written
  2^16 + 600 cycles in. Under COAL_COUNT 2, a second record 200 cycles
  after the old expiry must raise the event by the count alone. A write of
  900 one cycle before the expiry must move the rise to ``t + 903``, and
  one of 200 must leave it at ``w + 4 = t + 603``. A write of 0, 900 or 200
  one cycle after the expiry must leave the rise at ``t + 603``, and the
  next record must then run a timer of 900 or 200.
- A write of 0, 900 or 200 accepted in cycle ``t + 600`` itself is too late
  for the running timer, so the rise must stay at ``t + 603``. These three
  trials have no probe read.
- ``irq_count`` primes records under one COAL_COUNT, writes another and adds
  records. No event may come from the write itself. The next record must
  raise the event when the count is lowered below the number pending, to it
  or to 0, and the fifth record when it is raised from 3 to 5. A write of 3
  against two records pending under 5 is then accepted -3 to +4 cycles from
  the third record's response. That record must be compared with 5 up to
  offset 0 and with 3 from offset 1 on.
- ``irq_wrap`` writes COAL_TIMEOUT to a timer that has run under 0 for 600,
  200 and 2^16 + 600 cycles. After a wrap ``t`` is the start of the
  current lap, so a write of 1,000 must raise ``irq_o`` in
  ``t + 2^16 + 1003``, and writes of 200 and 602 in ``w + 4`` and ``w + 5``.

Eight tests check orderings of the interface specification at the ports:

- In ``key_stale`` the key manager model puts a word with the ID of an ended
  request on the stream in the cycle that the request's result packet ends,
  and it keeps taking requests while that word waits. The requests end by
  KEY_TIMEOUT or by an abort, with served jobs queued behind them. No request
  may carry the ID while the word waits, KEY_DROPPED must count the word, and
  every queued job must return its own result or KEY_ERROR.
- In ``key_halt_race`` every other core is halted, and the halt of core 0 is
  written at each offset from just before the doorbell of a secret job to
  four cycles past its key request. A halt answered OKAY must hold, DBG_CTRL
  must read it and DBG_STATUS must be answered, and the job sends no key
  request until the halt is cleared. A refused halt leaves no halt bit.
  With two or more cores, a secret job is then submitted while only core 0
  is halted. If another core takes it, a second halt of core 0 must be
  answered OKAY and DBG_STATUS of core 0 must still be answered.
- In ``key_stale_wait`` and ``key_stale_held`` a request of context 1 ends
  by KEY_TIMEOUT or by an abort, and the key manager model holds the final
  word of its result packet. A served secret job and a public job of
  context 0 are then staged on core 0, with the other cores halted and the
  key words timed to meet the public operand beats. In nine other key tests
  with one core we saw ``key_in_ready_o`` low only next to a reset, and in
  these two only after key words met such beats. In a cycle with the ready low
  the model presents a word with the ended ID and lets the final result word
  go, in the same cycle in ``key_stale_held`` and one or more cycles later,
  with the word still waiting, in ``key_stale_wait``. The word must be
  dropped and counted in KEY_DROPPED, no request may appear with its ID
  while it waits or in the cycle after, and the served jobs that follow
  must return their own results under the reused IDs. Each test fails if no
  round frees the ID under a waiting word. With seed 1 this happens in 5 of
  24 rounds of ``key_stale_wait`` and 10 of 24 of ``key_stale_held``, with
  one core and with two.
- In ``key_stale_reuse`` the model holds the key result stream while
  context 0 posts secret jobs that get no key words, and the context is
  aborted after each batch. The ABORTED packets keep their IDs, so every ID
  is held after eight aborts with one core and after two with four. Each
  round then posts a served secret job, which can get no ID, and lets
  exactly one packet go with a word of its ID presented in the cycle that
  its final word is taken. The waiting job's request must carry that ID,
  the only free one, and must not appear in the cycle after the word. Its
  own packet is then held, so every ID is in use again for the next round.
  The test runs ``CreditJobs`` rounds, then releases the stream and checks
  every packet, record and dropped word. Nothing else uses the operand
  stream, so the word is taken in the cycle it is presented. Every request
  came two cycles after the stale word was taken, the earliest the rule
  allows, with one, two and four cores. The covers ``IdsExhausted`` and
  ``IdsPastSlots`` of ``slx_key`` record that every ID was held and that
  more IDs were in use than the slots can hold.
- In ``key_halt_cycle`` the halt of core 0 is written at 27 consecutive
  cycle offsets from the doorbell of a secret job, so that it is performed
  before, in and after the cycle of the job's dispatch. The key words come
  200 cycles after the request. With the other cores halted, a halt
  answered OKAY must hold and the job must send no request until it is
  cleared. With the other cores free, the job must go to another core,
  DBG_STATUS of core 0 must be answered and exactly one other core must
  refuse a DBG_CTRL write. After a refused halt, DBG_STATUS and DBG_CTRL
  reads of core 0 must be refused while the job is staged, and no halt bit
  may remain. With seed 1 the last halt taken with the other cores halted
  was performed 4 cycles before the key request and the first refused one
  3 cycles before.
- In ``key_abort_held`` the model holds the key result stream after the
  first word of a packet of context 1. Context 0 runs public jobs beside a
  secret job that waits for its words, context 2 runs public jobs, and
  context 0 is aborted. The abort must end within the bound while the
  stream is held, the records of context 2 must be posted before it is
  released, and the held job's record must follow its own packet. In a
  second part the other cores are halted while context 1 posts two secret
  jobs, so both result slots of core 0 wait on the held stream. A public job
  of context 0 is staged on that core at least 600 cycles before context 0
  is aborted, long enough for its reduction to end. It may end ABORTED or with
  its real result (it ended ABORTED with one core and with two), and the
  abort must again end within the bound while the stream is held.
- In ``irq_race`` the completion bit of context 0 is set and enabled, and
  the memory holds the write response of the next record of that context.
  It releases the response at an offset of -20 to +3 cycles from the edge
  that accepts an IRQ_STATUS write clearing the bit, one offset per run, and
  at every third offset again with the bit masked. COAL_COUNT is 1. The
  offset is counted between the edges that close the two handshakes, so the
  specification's rule ``b >= t - 1`` reads as an offset of -1 or more, and
  the bit must read 1 after the write exactly then. In every cycle of the
  trial ``irq_o`` must be high before the clear takes effect (two cycles
  after the write handshake), and afterwards exactly when the bit is kept
  and the event has reached it (three cycles after the response). The
  measured delays to the fall and to the rise must be those two values, and
  at the offset where they meet the bit must stay set and ``irq_o`` must
  not fall.

In ``zeroize`` the strap is set and the lock is clear. Each secret job of
context 0 runs while, with two or more cores, a public job of context 1 is
halted before its first update on another core. Round ``i`` aims its
secret job at core ``i mod NUM_CORES``. The public job is held on the next
core and every other core is halted until the secret job is staged, so the
dispatch rule leaves only the target core. The testbench reads the
slot storage of every core by hierarchy, with the paths kept in
``dv/top/slx_tb_zero_paths.svh``. In the cycle in which the secret job's
record address is first valid on AW, every staging and result bank must be
zero or hold what it held before the job, and the job must have changed at
least one staging bank of the target core (and one result bank for a DONE
job). The core of the secret job is the one that refuses a DBG_CTRL write
while the job is staged.
After the record, that core must answer the debug window again within 2,000
cycles, and then its staging banks are checked once more. It must read IDLE
and answer a DBG_DATA read of every register with SLVERR and zero data. A
job aborted while it waits for key words may post its record before its
slot is cleared, so its staging banks are checked only at that point. The
halted public job must read back its start state before and during the
secret job. A public job is then halted before its first update and read
against the start state of the reduction algorithm note, words above the
value included.

``Z_core`` ends in the cycle before the core offers the secret job's result,
so in the first cycle of every secret result offer the testbench reads the
core's registers by hierarchy and fails on any nonzero bit. The paths below
``slx_core`` are listed once in ``dv/top/slx_tb_zero.svh``:

- ``slx_red``: both carry-save vectors of a, b, u, y, m and n, the zero
  flags, a0, b0, 3*a0 and 3*b0;
- ``slx_ctl``: delta and its parity, the k*b0 and -v*b0 tables and the three
  zero flags;
- ``slx_seq``: both copies of the update count, the iteration count and the
  zero flag;
- ``slx_cpa``: every register of both lanes, the output and funnel
  registers, the sign, unit and top-bit flags and every word buffer entry;
- ``slx_chk``: the residues, the port residues and written bits, the
  rotated g, the product, coefficient and modulus terms, the resolver, the
  fold exponent and the sign.

Each round must see exactly one such offer, from the core of the secret job,
except the job aborted while staged, which is cancelled before a core takes
it and must see none. The kinds read are fast XGCD of a random pair and of
two even operands, constant-time XGCD and INV, a fast INV that is not
invertible, a constant-time zero operand (substituted), a key error and an
abort in the core. The same registers are
asserted zero by the ``Zeroized`` assertions of the core units and of
``slx_core`` in every simulation. ``zeroize`` runs at W = 64 and 256 with one and two
cores. With two cores the rounds alternate between the cores, and core 1
takes the key error and the job aborted while staged. The test fails when
the core that refuses debug is not the target, or when a core of the build
has offered no secret result by the end of the test.

The stage's own flags are read by a watch in ``dv/top/slx_tb_zero.svh``
that follows each secret staging slot from its key grant. Its clearing
starts in the cycle after the core releases the slot, or after the abort of
its context when no core took it, and the slot is read in the first cycle
after its ``ceil(W/128) + 1`` clearing cycles and whenever a test asks. The
nonzero, range, low and high fields of the scan results register must then
be zero unless the register holds a new beat of the other slot. The slot's
nonzero and range flags, operand status, trailing-zero, highest-bit, power,
swap and bit-length registers must be zero. Once no stream runs, the
offset, shift, swap and substitution registers of the word stream must be
zero, or, if no stream has run since the grant, read as they did at the
grant, because they keep power-up values until the first stream. ``zeroize``
reads every round this way. ``zeroize_scan`` runs four secret XGCDs at
w = 100 with a0 = 2^99 + 12345 and b0 = 2^98 + 67891: one alone and read
again 2,500 cycles after its final key word, one with bit 110 set in b0,
one staged while a constant-time public job holds the core and then
aborted, and one aborted before its final key word. It runs at W = 256 and
in the W = 1,024 two-core build.

The debug window reads a core only while it is halted in ITER, so it does
not show an idle core after a secret job. We also read the next public job,
halted before its first update, whose state must equal its start state
exactly. That job is held on the core of the secret job in every round.

``key_timeout_edge`` runs one secret job at a time under a KEY_TIMEOUT of
200 and places its key words on chosen edges around the deadline
``D = r + KEY_TIMEOUT``. No other key word and no public job is in the
engine, so no operand beat holds the word buffer, and every word is expected
to leave it in the cycle after its handshake. The key manager model holds the
result stream until every word has been taken, and the test fails if the
final word is not taken on its planned edge.

- In the first sweep only the final word is held back, and in the second the
  last two words are taken back to back. The final word is taken from
  ``D - 5`` to ``D + 3``. Taken by ``D - 2``, it must end the request served,
  with the result of the reference model in the packet and a DONE record.
  Taken from ``D - 1`` on, it must end the job with a KEY_ERROR record and
  a one-word status-only packet.
- KEY_DROPPED is read before and after each job. It must not change for a
  served request. For a request that timed out it must rise by one for the
  final word and by one for every other word taken in cycle ``D - 1`` or
  later, because such a word cannot have left the buffer by ``D - 1``.
- The third sweep holds ``key_req_ready_i`` low up to the cycle before
  ``D + e`` for a job that gets no words. For ``e`` from -2 to 0 the request
  must be taken in cycle ``D + e`` and end with KEY_ERROR and its packet. For
  ``e`` of 1 and 2 it must be withdrawn with no packet, and the first cycle
  with ``key_req_valid_o`` low must be ``D + 1``.

The buffer hold by operand beats of a public job on the same core is not
swept. The specification ties the hold to the cycle in which the staging
unit takes a beat, and it gives no fixed distance from the R handshake at the
memory port to that cycle, so the testbench cannot place a hold on a chosen
cycle.

``dv/top/tests.list`` holds one run per line as the test name, the build
width and, for ``reorder``, the least number of cores. Every line runs with
one core and again with two. Eight tests run again at W = 256, where operands
have middle beats, the reset sweep outlasts the first doorbell and a
constant-time job is long enough to overlap another context. ``finding4``
and ``reorder`` run at W = 256 only. The key tests run at W = 64, and ``key_basic``,
``key_framing``, ``key_abort``, ``key_reset_sweep``, ``key_slverr`` and
``key_ct`` run again at W = 256, where ``key_basic`` and ``key_ct`` add a
declared width of 200 so that bits above w fit in the operand words.
``abort_blocked``, ``abort_key``, ``abort_halted``, ``abort_flood`` and
``weights`` run at W = 64 and W = 256 and in every wide build, all of which
have two or more contexts.

Result slots
------------

``result_slots`` halts every core but core 0, so that every job of the test
runs there, and follows core 0 through DBG_STATUS and BUSY0 with the strap
set. Each state read follows a DBG_CTRL write that selects core 0. A core
counts as stopped when every poll over 3,000 cycles reads SLOT and BUSY0
rises by exactly the number of cycles between its first and last read. A
core passes through SLOT on its way to a free slot, so a single SLOT reading
counts only when it still reads SLOT 200 cycles later. The test runs at
W = 64 with one and two cores.

- Write held. The memory holds WREADY low from the start, and short public
  jobs are posted one at a time, each to the next context. Each must end in
  IDLE until one ends in SLOT, which must not come before two results have
  finished. Three more jobs are then queued. The first must be staged, the
  third must not be staged while the core stays in SLOT, and the second is
  only counted. Once W is released, the result writes must start in the
  order in which the core finished the jobs.
- Key result stream held. The key manager model holds ``key_out_ready_i``
  low from the start, and a secret job of context 1 presents its packet. A
  public job of context 2 must then be written and get its record while that
  packet waits. A secret job of context 3 takes the freed slot, and the next
  public job must stop the core in SLOT. Three public jobs of contexts 5 to
  7 are queued behind it as above, and no waiting public job may write a
  result or a record before the release. An abort of context 5 must end
  within the bound with an ABORTED record for its staged job, and the
  oldest queued job must take that staging slot. After the release the
  older secret packet must end before the younger one starts, and each
  secret record must follow its own packet.
- Same exit. The ABORTED packet of a secret job of context 0 that got no key
  words holds the stream. Secret jobs of contexts 1 and 2 then fill both
  slots without starting a packet, and a public job behind them must stop
  the core with one more job staged. After the release the ABORTED packet,
  the older and the younger secret packet must go out in that order.

With seed 1, on one core and on two, core 0 reached SLOT at the seventh job
with W held, and the result writes of the six jobs before it had their AW
accepted by then. Exactly one of the three queued jobs must be staged
behind a stopped core, because the held job keeps its staging slot.
The older-first rule is not checked for the exit of a record without a
result write, because the specification does not say when such a record
counts as posted, so we have no stimulus that holds that exit.

Builds
------

``dv/top/configs.list`` names the builds of the top-level testbench and the
tests each one runs, and ``make test`` runs all of them. A check is named
``top_TEST_cCORES_wW``, with ``_xN`` added when the build has N contexts
other than eight (``top_smoke_c1_w64_x1``).

Every build starts from the random initial state of Verilator seed 1. The
one-core W = 64 build then runs its whole list again from seed 2, and those
checks end in ``_s2``. ``TOP_SEED`` picks the seed of a run by hand.

======  =====  ========  ============================================================
W       Cores  Contexts  Tests
======  =====  ========  ============================================================
64      1, 2   8         every W = 64 line of ``tests.list``
256     1, 2   8         every W = 256 line, ``reorder`` and ``abort_cross_reads`` with
                         two cores only
64      1      1         smoke, random_jobs, abort, ct_compare
64      4      1         smoke, random_jobs, abort, ct_compare, key_stale_reuse,
                         read_error_drain, abort_reads, cq_two_bad, halted_abort
512     3      16        smoke, random_jobs (16 jobs), abort, ct_compare (16), reorder,
                         abort_blocked, abort_key, abort_halted, abort_flood, weights
1,024   2      8         smoke, random_jobs (16 jobs), abort, ct_compare (16), reorder,
                         abort_blocked, abort_key, abort_halted, abort_flood, weights,
                         pp_budget, abort_cross_reads, zeroize_scan
2,048   1      16        smoke, random_jobs (12 jobs), abort, ct_compare (12),
                         abort_blocked, abort_key, abort_halted, abort_flood, weights
======  =====  ========  ============================================================

The ordering properties add little to a build. Built one at a time on one
thread, beside each other on the loaded build machine, the W = 256 two-core
testbench took 152 s of CPU with them and 149 s without, and the W = 512
three-core build with 16 contexts took 295 s with them and 298 s without.
The test runs of both builds differed by less than the spread between
repeated runs.

A job count in brackets keeps an evenly spaced subset of the test's vectors,
to bound the run time of the wide builds. The subset of ``ct_compare`` keeps
at least two jobs of each opcode at w = 64 and at the build width, and
``smoke`` runs both opcodes in both modes at the build width. ``abort`` keeps
its whole set.

Debug window
------------

The debug tests use only the register port and the strap. Their expected
readouts come from the model. ``dv/model/debug_trace.py`` writes the core state
before the first update and after each update cycle of four jobs at W = 64
into ``dv/tests/cases/debug_trace_w64.txt``, and checks every job against
``math.gcd``, ``pow(x, -1, m)`` and both Bezout identities in exact integers.
A readout of a job that has no trace (a constant-time job halted in flight) is
checked against both identities on the core's own operands, computed by the
testbench from the vector's power and swap.

A halted core takes no new job. To hold a job before its first update, a
test therefore halts every core but the last, submits the job and halts the
last core at the first operand read of the job. That read shows the job
staged, and it comes at least the memory latency before the job can reach
ITER. The test then takes the core that reads halted with the job's
register, a count of 0, ``a = a0`` and ``b = b0``, checks that it is the core
that was left running, and releases the other cores. The tests work with one
core and with two.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Test
     - Cases
     - Expected
   * - debug_step
     - Four traced jobs (a swap with a common power of 2^3, an INV whose
       delta starts below 0, a full-width XGCD and a constant-time XGCD with
       hold cycles), stepped through every update cycle. With one core, a
       step is also written before the job reaches ITER.
     - After k steps every word of a, b, u, y, m, n, delta and the count
       equals row k of the trace, and the words above each register read as
       its extension. The update that ends the run releases the core with
       halt still set, and the record matches the model.
   * - debug_halt_resume
     - Each traced job stepped part way, then an undisturbed run followed by
       twelve copies halted at 1/16 to 12/16 of its span, and a constant-time
       job halted up to 40 times
     - Readouts equal the trace row of their count or meet both identities.
       At least three halts land in mid run, and every record equals the
       model, as the undisturbed run does.
   * - debug_refused
     - Strap low, then the lock set, each with six jobs and other register
       traffic running
     - SLVERR on every read and write of the four debug registers and every
       core. DBG_SELECT and the halt bits keep their values, and the jobs
       complete.
   * - debug_secret
     - A secret job served by the key manager model, submitted with every
       core halted, then the cores released
     - No core refuses and no key request is sent while every core is
       halted. Once released, only the core holding the job refuses until
       its record, which reads DONE with zero iterations.
   * - debug_permission
     - Every core halted while three contexts submit two jobs each, strap
       dropped, then core 0 alone halted while six more jobs are submitted,
       abort of a constant-time job held on a halted core after one step,
       lock set after two steps of another
     - While every core is halted, no record, no operand read, and every
       core reads IDLE. The strap drop clears the halt bits and the waiting
       jobs complete. With core 0 alone halted, core 0 reads IDLE throughout
       and the jobs complete on the other core. With one core they stay
       unread for 3,000 cycles and complete once the halt is cleared. The
       aborted job ends ABORTED within the abort bound, and the lock releases
       the halted core.
   * - debug_reset
     - Halt, reset, a debug read and write presented in the first cycle after
       the release, then four rounds of strap pulses in mid job, two of them
       while halted
     - SLVERR during the sweep, no halt bit after it, every job completes,
       and a strap pulse clears the halt bits.

Expectations left open
----------------------

The specification leaves some values free, and the scoreboard then accepts
either outcome:

- A job of an aborted context may end ABORTED or with its real status. Its
  iteration count and result area are not checked.
- The record of a failed record write is not checked, and the context must
  reach idle afterwards so that software can disable it.
- A WRITE_ERROR record must carry the iteration count of the run, since the
  job ran.
- A secret job caught in a core or a staging slot by an abort may end
  ABORTED or with its real status. Its record and its result packet must
  agree with whichever it is.
- A secret job that had not yet reached a staging slot when its context was
  aborted or the engine was reset may end without a key request.
- The number of results that the write path takes out of the result slots
  of a core while W is held is not stated. ``result_slots`` requires at
  least two finished results before SLOT and reports the count.

Core and unit tests
-------------------

The core testbench (``dv/core``) runs the model's vector files against
``slx_core`` alone. All 65,536 pairs at W = 8 run in both modes and with
aborts, and seeded and corner sets run at W = 16, 64 and 256 with random
backpressure, constant-time cycle checks, aborts, resets, and an upset of u
after the reduction that must cause a flagged rerun (one upset) or FAULT
(an upset in both runs). The abort runs also hold the result slot closed
after a job's reduction and abort the job while it waits for the slot, which
must end it as ABORTED within the abort limit of the core. At W = 1,024 the
corner set and 20 constant-time random pairs run. ``unit_red_loop`` runs
every W = 8 pair through ``slx_red`` and ``slx_ctl`` with the proof
properties bound in as concurrent assertions. The ring, DMA, completion,
staging, key and FIFO units have their own testbenches under ``dv/unit``.

``unit_key`` drives ``slx_key`` from two stand-in cores with two staging
slots each and a key manager model with random stalls on all three
channels. Its requests answer with interleaved words, and about a fifth of
them break (an error word, an early or missing last, or silence until
KEY_TIMEOUT), each followed by a late word. Stray words use IDs that are
never issued, aborts pulse on random contexts, and a stretch of refused
requests makes requests time out before they are accepted. The testbench
checks every routed word against its slot, that no ID is issued twice while
in use, that exactly the accepted requests get their result packet, and
that every word sent is either routed, dropped (counted by the ``dropped_o``
pulses) or the word that failed its request. Two directed cases follow the
random run, because the random run withdraws a request only by chance of its
seed. In the first, a granted request waits on ``key_req`` with ready low
until its context is aborted, and a second one until KEY_TIMEOUT. Each must
fall without a handshake, the first within 8 cycles of the abort and the
second 3,000 to 3,004 cycles after it rose, and only the second pulses
``fail_o``. Neither gets a result word, and a request issued while the first
one's status-only result is owed must take another ID. Both IDs are issued
again once their results have passed. In the second case, the first word of
a request waits on ``key_in`` behind a full intake while the request is
aborted and its result packet frees the ID. The next request must get
another ID, the waiting word must be dropped and counted, the new request
must receive only its own words, and the freed ID must be issued again once
the word is gone. ``unit_cpl`` checks the length, data and status of every
secret result packet. Its error path also carries secret jobs cancelled from
staging as ABORTED, most of them with a granted key request. Each of those
must get exactly one status-only packet with its ID, and a job without a
granted request must get none.

In ``unit_cpl`` one core result in 25 arrives with one bit of its token
flipped (in the context, sequence number, secret flag, key ID or any other
bit), while its parity and route stay those of the job. The testbench
expects from the interface specification a FAULT record in the job's own
slot, with no result write, zero iterations and the tag and index as
offered, and a one-word FAULT packet for a secret job. The run must see
more than 20 such jobs, more than 5 of them upset in the context or
sequence number, and at least one secret job. In every test with
assertions on, the core asserts that the token it offers matches its parity
and route (``TokenCoversResult``).

Two directed cases close the ``unit_cpl`` run, with aborts held low and no
delay in the stand-in cores:

- Core 1 fills both result slots with secret results while the key port is
  stalled, and then offers a result that ended at dispatch without data.
  It must wait, although core 2 has a free slot. Meanwhile core 0 offers an
  ABORTED result and, in the next cycle, a result without data, which is
  refused because the bypass still holds the ABORTED record. It must be
  taken in the cycle after.
- Every core offers eight ABORTED results back to back, three of them secret
  with a key ID, while the error path offers jobs of its own. A result then
  often meets a bypass that still holds the record or packet of the one
  before, and every record and packet must still arrive exactly once.

In every cycle of the run the testbench checks two rules at the result port
of each core. A result other than ABORTED is taken only while
``res_slot_ready_o`` is high, and once refused it is taken in the first
cycle in which ``res_slot_ready_o`` is high. The run must see results
waiting for a slot, results taken after a refusal and ABORTED results
waiting for the bypass. These cases kill mutants m49 and m50.

``unit_cpl`` also runs a second ``slx_cpl_reorder`` with four contexts
beside the main run. In each of six cases a record of context 0 waits in the
storage, either behind a full post FIFO or behind an older record of its
context that passes it. The output then takes one record every 1, 2 or 3
cycles, and in the cycle after each one an in-order record of another
context arrives, as long as that context has credit left. The stored record
must leave with at most 4 + NX - 1 = 7 other records ahead of it, counted
from the cycle it was stored, and every record must leave in order with its
own tag.

``unit_stage`` runs 2,000 random jobs through one ``slx_stage`` at
W = 1,024 with four contexts, against staging done in exact integers.
Stand-ins for the DMA, the key manager, the ring and the core add random
read latency, error beats, beats of other clients, key failures, stalled
cancels, aborts of every context and one reset in mid-traffic. Besides the
offered jobs and the word streams, the testbench checks the following:

- Every aborted staged job gets exactly one cancel, with its own token and
  status ABORTED, and never while a read of the job waits on the request
  port or is not answered in full. Cancels of one context leave oldest
  first, and those of different contexts may leave in any order.
- A cancel is free to go once every read of its job has been answered and
  no older cancel of its context is waiting. Such a cancel must be offered
  within ``CancelSlack`` = 3 cycles, counting only cycles in which no cancel
  is offered, whatever the reads of other contexts do. The run prints the
  longest such wait, which is 2 cycles.
- Whenever a secret slot leaves its clearing, the banks, bank read
  registers and statistics of the slot must be zero (``slot_clean``), and
  so must everything that the scan and the stream derive from the words
  (``scan_clean``): the nonzero and range flags and the operand status of
  the slot, the scan results register unless it already holds a beat of the
  other slot, and the offset, shift, swap and substitution of the word
  stream unless a stream is running.

Six directed cases follow on the idle unit. The memory stand-in takes read
requests and sends beats only as each case allows, so a read can be held on
the request port or outstanding for as long as the case needs.

- SLVERR on the first beat of A, once with B outstanding and once with B
  still on the request port. The job must be offered as READ_ERROR only
  after the last beat of B.
- An abort with A outstanding and B on the request port. B must still be
  requested, and the cancel must come after its last beat.
- Two jobs of one context die together, the older with both reads
  outstanding and the younger a secret job waiting for its key. No cancel
  may leave while the beats are held, and the younger must then leave
  after the older.
- ``case_abort_turns`` aborts context 0, whose slot has both reads
  outstanding, and after that abort has ended, context 3, whose secret slot
  has issued none. It runs once with the reading slot the older and once with
  it the younger. While the beats are held, the cancel of context 3 must be
  taken at most six cycles after its abort is driven. The cancel of
  context 0 must follow after its last beat.

``unit_ring`` runs ``slx_regs`` and ``slx_ring`` together against a memory
model and a stand-in for the stages, cores and ``slx_cpl``. Two of its cases
cover races at the register port:

- ``halt_against_secret`` posts 192 secret descriptors on one context while
  halt writes for core 0 land at random points. A halt answered OKAY must
  read back as set, a monitor checks that no secret job is staged on a core
  whose halt bit is set, and the case requires both outcomes (OKAY and
  SLVERR) and at least one halt write that meets a secret pick for core 0
  in the cycle before and in the cycle it is performed.
- ``irq_clear_meets_event`` sets a completion event one cycle before, in,
  and one cycle after the cycle in which a W1C write of IRQ_STATUS is
  performed. The bit must read 1 after the write in the last two cases and
  0 in the first.

Three more cases cover dispatch and abort. The stand-in can hold one staged
job behind the running one on each core and cancels it when its context
aborts, as ``slx_stage`` does.

- ``abort_blocked`` fills both cores with long jobs of one context, one job
  of a second context staged behind them and the fetch buffer with two more
  of each, the second context's last. Its abort must end within 400 cycles
  while no job of the first context completes, with three ABORTED records
  and exactly one cancel. New jobs of the restarted context then each get one
  record, and no aborted job is dispatched.
- ``abort_halted`` halts every core with a secret job first in fetch order.
  Nothing is dispatched, the abort of the other context ends within 400
  cycles during the halt, and the secret job completes after the release.
  With core 0 alone halted, three contexts complete on core 1 and core 0
  gets no dispatch. A monitor fails any offer to a core whose halt bit was
  set in the cycle of the pick.
- ``weights`` posts ``24*w`` jobs on each of four contexts with weights 1 to
  4 during the sweep. Up to the last fetch of the first context to run out,
  every window of 40 fetches, and of 40 dispatches, must give each context
  ``n_c`` with ``|n_c - 40*w_c/10| < w_c``.

Four cases send descriptors to the record path between dispatches.
``record_path_batches`` uses two completion slots for one job, two
BAD_OPCODE descriptors and two jobs, with CQ_HEAD released after each
batch. ``record_path_abort`` uses four slots, halts every core, fetches
four jobs, aborts, releases the halts and runs two more.
``record_path_pairs`` puts one to four record-path descriptors between
jobs in a ring of two slots, which includes a step of two laps.
``record_path_passing`` lets record-path entries leave while a job waits
for a core. DispSeqOrder and ErrSeqOrder check every dispatch and every
record-path entry against the oldest slot of its context that is still
open.

Target checks
-------------

``make test`` runs three sets of ``make perf`` and ``make faults`` as
separate checks, each built in its own folder under ``build/``. A check
fails when a figure misses its target in the requirements or cannot be
measured, for example when a run ends early or measures fewer jobs or points
than its set holds.

==================  =========================================  ==============================
Check               Set                                        Figures
==================  =========================================  ==============================
perf_fast_w1024     1,000 seeded pairs with odd b0, XGCD and   mean iterations, pre- plus
                    INV, fast mode, core harness, W = 1,024    post-processing cycles per job
perf_load_w1024_c2  ``sustained``, W = 1,024, two cores        busy share of each core in the
                                                               dispatch window
faults_w64          1,000 uniform and 225 named upset points,  reported share of the
                    W = 64, seed 1                             result-changing uniform upsets
==================  =========================================  ==============================

The dispatch window of ``sustained`` runs from the first operand read to the
first operand read of the last job. It leaves out the descriptor fetches
before the first job and the drain after the last.

Coverage
--------

Coverage is collected from the runs of ``make test`` themselves. With
``COVERAGE=1`` in the environment, ``scripts/unit.sh``,
``scripts/core_tests.sh`` and ``scripts/top_tests.sh`` build with
``--coverage-line --coverage-user``, and every run writes its own data file
``build/coverage/dat/CHECK.dat``, named after its check. Before it builds
anything, each script adds the runs it will start to
``build/coverage/expected.txt``. ``dv/coverage/coverage.vlt`` turns line
counting off for ``dv/`` and ``formal/``, because the testbench counters only
slow the runs. Covergroups are not affected by it.

``make ci`` runs the unit, core and top-level tests once in this way and
then the recorded check ``coverage`` (``scripts/coverage.sh``). ``make
coverage`` runs the same two steps on its own and prints the figures.
``make test`` builds without coverage, and the mutant runner still takes its
commands from its dry run.

The check merges the data files with ``verilator_coverage`` and counts:

- line points of ``rtl/``, one for each source line of a statement block;
- branch points of ``rtl/``, one for each arm of an ``if``, a ``case`` or a
  conditional operator;
- every bin and cross bin of every covergroup in the data, and every cover
  property of the RTL.

A line or branch point is counted once for its place in the source, and it is
hit when any instance of its module hits it in any run of any build. The check
fails when:

- lines or branches are below 90%;
- a bin or an RTL cover property is never hit and is not excluded;
- a run listed in ``expected.txt`` left no data file;
- a line of the merged data does not parse;
- an RTL module that is not excluded has no points at all.

``build/coverage/missed.txt`` lists every missed point.
``dv/coverage/exclusions.txt`` holds every exclusion with its reason, one to a
line. An exclusion names a file, a file and line (``FILE:LINE``), a line range
(``FILE:FIRST-LAST``) or a bin (``cover:GROUP.POINT.BIN``). An excluded bin
that is missing from the data fails the check, so that no stale exclusion
stays.

Unit and core cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit testbench has a file ``slx_UNIT_cover.sv`` next to it, which binds a
module of covergroups to the unit's ports. The core testbench adds
``dv/core/slx_core_cover.sv`` and the ``slx_ctl`` covergroup of the reduction
loop test when it is built with coverage. Bins are plain values and crosses.

==================  ===================  ==============================================================
Covergroup          Test                 Bins
==================  ===================  ==============================================================
slx_fifo_cg         unit_fifo            empty, partial and full, push and pop (idle, refused or held,
                                         taken) and their cross, clear at each level
slx_ctl_cg          unit_red_loop, core  every command, each select line of a (9) and u (26) in the
                                         first slice, sign of delta in ITER, zero_run_o
slx_ring_state_cg   unit_ring            every context state crossed with idle
slx_ring_flow_cg    unit_ring            descriptor fetch and dispatch stalled and taken, abort, bad
                                         pointer, record error
slx_ring_error_cg   unit_ring            each descriptor check status and ABORTED on the error path,
                                         error path stalled
slx_stage_job_cg    unit_stage           staged status (DONE, ZERO_OPERAND, RANGE_ERROR, READ_ERROR,
                                         KEY_ERROR) crossed with the opcode, common power crossed with
                                         swap
slx_stage_flow_cg   unit_stage           dispatch and operand read stalled and taken, staged job held,
                                         abort, abort with a read pending, release, cancel stalled and
                                         taken, key request waiting and granted
slx_dma_axi_cg      unit_dma             each R response on a middle and a last beat, each B response,
                                         AR, AW and W stalls
slx_dma_grant_cg    unit_dma             a request taken from each read client
slx_dma_client_cg   unit_dma             read clients in contention, write request stalled and taken,
                                         write done with and without error
slx_cpl_result_cg   unit_cpl             results of each core, each core status crossed with secret,
                                         rerun
slx_cpl_flow_cg     unit_cpl             each descriptor check status, a secret cancel with and without
                                         a granted key request, secret result words stalled and
                                         taken, their final status, write error, record error,
                                         interrupts, rerun and fault counts
slx_key_port_cg     unit_key             request stalled and taken, operand word (middle, last, error),
                                         operand stall, result stalled and taken, result status
slx_key_grant_cg    unit_key             a grant to each core
slx_key_slot_cg     unit_key             both cores waiting, a failed slot, a dropped word, abort
slx_core_job_cg     core                 opcode crossed with mode and secret, common power, swap
slx_core_result_cg  core                 each status crossed with mode, rerun
slx_core_flow_cg    core                 result stalled, result slot busy, abort while busy, halted,
                                         debug step
==================  ===================  ==============================================================

The check counts the bins of the top-level covergroups
(``dv/top/slx_tb_cover.svh``) like those of the unit and core ones.

Results
~~~~~~~

``make ci`` ran every unit, core and top-level test of ``make test`` with
coverage on, on a clean clone pinned to two cores, and its coverage check
passed with these figures:

=================================  ===================  ======
Points                             Covered              Target
=================================  ===================  ======
Lines of ``rtl/``                  1,480 of 1,497       90%
                                   (98.9%)
Branches of ``rtl/``               1,144 of 1,176       90%
                                   (97.3%)
Covergroup bins and RTL cover      513 of 513, and 1    all
properties                         excluded
=================================  ===================  ======

The 49 missed lines and branches are listed in ``build/coverage/missed.txt``
after the run.

Proofs
------

``make formal`` runs the ring step with ``formal/ring_step.py`` and then the
SymbiYosys proofs in ``formal/``, one file at a time with
``scripts/formal.sh NAME``. A file passes only when every task in it ends in
PASS and SymbiYosys exits cleanly, and the ring step passes only when z3
answers ``unsat`` to every query. A bounded proof covers every trace from
reset up to its depth, and an unbounded one covers every cycle. The reduction
proofs drive ``slx_red`` and ``slx_ctl`` through a load and a fast-mode run of
free operands (a0 nonzero, b0 odd). Times are wall-clock times on a shared
machine with ``JOBS=1``, each file pinned to one core.

==========================  ============================================  ==============  ===========  ============  =========
Proof and tasks             Property                                      Engine          Depth        Time          Result
==========================  ============================================  ==============  ===========  ============  =========
ring_step                   The start state meets both identities, and    z3, integers    unbounded,   63 s          PASS
                            each of the 44 update rules keeps them and                    every W
                            divides m or n exactly
shift (W = 8, 12, 16)       Carry-save shift by 1 to 3 equals the         smtbmc yices    2, complete  24 s          PASS
                            arithmetic shift
zero (W = 8, 12, 16)        Carry-free zero flag equals value = 0         smtbmc yices    2, complete  20 s          PASS
algebra                     Exact division of a and u + k*b0 gives exact  smtbmc yices    1, complete  2 s           PASS
                            division of m - k*a0, at every W
bezout load to diff         INIT gives the start state, and an exact      abc bmc3        2, complete  under 2 min   PASS
                            update rule gives that rule's values within
                            the bounds (W = 8)
bezout run8                 Every select is an exact update rule for a,   smtbmc          unbounded    28 s          PASS
                            b, u and y, the state takes it, and the       bitwuzla,
                            bounds and normal form hold (W = 8)           1-induction
bezout hold8                After the zero only holds follow and every    smtbmc yices,   unbounded    under 1 min   PASS
                            value stays (W = 8)                           2-induction
bezout_w12 load to diff     load to diff at W = 12                        abc bmc3        2, complete  6 min         PASS
bezout_w12 run              run8 at W = 12                                smtbmc          unbounded    64 s          PASS
                                                                          bitwuzla,
                                                                          1-induction
bezout_w12 hold             hold8 at W = 12                               smtbmc yices,   unbounded    under 1 min   PASS
                                                                          2-induction
bezout_w16 load to diff     load to diff at W = 16                        abc bmc3        2, complete  10 min        PASS
bezout_w16 run              run8 at W = 16                                smtbmc          unbounded    101 s         PASS
                                                                          bitwuzla,
                                                                          1-induction
bezout_w16 hold             hold8 at W = 16                               smtbmc yices,   unbounded    under 1 min   PASS
                                                                          2-induction
termination case0 to case7  a or b is zero within N_ct(8) = 14 updates,   abc bmc3        20           2 to 5 min    PASS
                            with no hold before it (W = 8)                                             per case
ctl_upset                   The op register stays one-hot, delta keeps    smtbmc yices,   unbounded    1 s           PASS
                            its parity and the upset flag of ``slx_ctl``  2-induction
                            stays clear, for any input (W = 8)
key_out prove, cover        A kept result packet falls before ready only  smtbmc yices,   unbounded,   23 s          PASS
                            at its deadline, later words are discarded,   k-induction     base 16
                            KEY_ABANDONED counts once, and the final
                            word goes within KEY_TIMEOUT + words + gaps
ct valid, errors            Two cores in constant-time mode on different  abc bmc3        104          50 min        PASS
                            operands take, finish and release in the                                   (valid),
                            same cycles, and the first result comes by                                 45 min
                            step 102 (W = 8)                                                           (errors)
==========================  ============================================  ==============  ===========  ============  =========

The run proof is made inductive by run invariants in ``slx_fv_loop``. The
constant registers hold the operands, the select registers are exactly the
function of the op in flight that ``slx_ctl`` computes, the k tables follow
b0, and the run window follows the load. With these, a state that meets the
bounds and holds an exact rule leads to a state that does again.

The files ``bezout_w12`` and ``bezout_w16`` hold the tasks of ``bezout`` at
W = 12 and 16, with run8 and hold8 named run and hold. The same invariants
make the run proof inductive there, and no helper is added. Its base case is
decided at once, and nearly all of its time goes into the one query of the
induction step. We run that query with bitwuzla because yices took 207 s,
327 s and 394 s on the same models at W = 8, 12 and 16, and boolector had
not decided it at W = 16 after 10 minutes. The times in the table come from
``JOBS=1 taskset -c 7 scripts/formal.sh bezout`` (likewise ``bezout_w12`` and
``bezout_w16``), and the three files took 146 s, 465 s and 753 s. As a check
of the harness, a copy of ``slx_red_bezout`` that shifts b0 by one place
instead of two for the multiple 4*b0 fails Step in the W = 12 induction step
within 4 s.

``key_out`` drives ``slx_key`` alone with one core and two contexts, and
it follows Result timeout in the interface specification. The result slots
and the key manager are free inputs. A result word stays until it is
taken, a packet has one ID and at most four words, and its ID is in use
and no longer on ``key_req``. KEY_TIMEOUT is free in every cycle. The
harness counts a credit from ``max(KEY_TIMEOUT, 1)`` at the first offer, adds one for
each word taken or cycle without a word and subtracts one per cycle, and
the progress property is that a word is taken whenever the credit is zero.
The base case of 16 steps reaches a four-word packet cut at a deadline of 7.
As a check of the harness, a copy of ``slx_key`` whose result timer is
loaded with KEY_TIMEOUT instead of KEY_TIMEOUT - 1 fails the base case at
step 5, and one whose timer stops while ``key_out_ready_i`` is low fails it
at step 6. The same properties are also written as concurrent SVA in
``formal/slx_fv_key_out_props.sv``, which is bound into ``slx_key`` in
``unit_key`` and in every top-level build.

Bezout identities
~~~~~~~~~~~~~~~~~

No single proof asserts u*a0 + m*b0 = a and y*a0 + n*b0 = b on every cycle,
because that did not close (see the known issues). At W = 8, 12 and 16 the
identities follow by induction over the run from these links, each proved by
a solver:

=========  ==============================================================  ==================  =========
Link       What it proves                                                  Proof               W
=========  ==============================================================  ==================  =========
Load       The INIT load gives a = a0, b = b0, u = n = 1 and m = y = 0      bezout load         8, 12, 16
Start      That state meets both identities                                ring_step start     every W
Select     Every select that ``slx_ctl`` issues in the run is one of the   bezout run8         8, 12, 16
           44 update rules, with exact division of a or b and of u or y,
           and a, b, u and y stay within the bounds
Exact      The matching division of m or n is then exact                   algebra, ring_step  every W
                                                                           exact
Values     From any state within the bounds, a select with exact           bezout shift1 to    8, 12, 16
           divisions gives that rule's six values, again within the        diff
           bounds
Ring       Each rule keeps both identities                                 ring_step ring      every W
Hold       After the zero only holds follow and the values stay            bezout hold8        8, 12, 16
=========  ==============================================================  ==================  =========

The proofs named are those of ``bezout``, and their copies in ``bezout_w12``
and ``bezout_w16`` give the links at W = 12 and 16.

The ring and exact queries are over unbounded integers. For the exact
queries the quotient of m or n is given as a term, split on b0 mod 4, because
z3 did not decide the same claim written with ``mod`` within 60 s. A further
query shows that an odd b0 leaves only the residues 1 and 3.

The rule table of ``formal/ring_step.py`` is checked before any query runs.
Its rows must map one to one onto the a-side and b-side ops of
``slx_core_pkg`` (op OpSideA or OpSideB plus the Bezout line of the case and
k). Every step of the reference model, on all pairs of 6-bit operands and on
300 seeded pairs of 16 to 256 bits, in both modes, must be the row of its
case, shift and k, with exact divisions and the same next state, and every
row must be taken (137,558 steps). The rules that the step tasks apply per
select line (``slx_fv_red_props``) are written apart in SystemVerilog with
the same line order, and their agreement with the table was checked by
reading only. The identities are also checked on every cycle of all W = 8
pairs in simulation (``unit_red_loop``).

The constant-time proof leaves the arithmetic to the proofs above:

- The checker verdicts (Bezout, inverse and result port) pass.
- The zero flags of ``slx_red`` are free, except that the zero has been seen
  by the post check. The termination proof gives this for declared width 8
  only, and the exhaustive W = 8 vector runs give it for narrower widths.
- The CPA sign and unit flags are free in each copy.
- The upset flags of ``slx_ctl`` are cut and held clear. ``ctl_upset``
  proves that they stay clear from reset for any input of ``slx_ctl``, so
  the cut removes no trace of the harness.
- Both copies share the opcode, the declared width and the stage latency,
  and differ in operands, common power, swap and, in the errors task, operand
  status. Jobs are not secret, and the result slot and result handshake are
  always ready.
- The debug request of each core is tied idle. A core sees exactly this
  while debug is not permitted, because ``slx_regs`` refuses debug writes
  then and clears a halt or step one cycle after the permission drops.

The errors task allows ST_DONE in both copies, so its pass covers every
trace of the valid task as well. On the RTL with the debug unit both tasks
were run to depth 104 and passed. The valid task ran alone on a core of its
own, on the RTL of commit 5907d07, in 3,586 s (3,389 s of CPU), with
``sby -f ct.sby valid`` under a hard limit of 150 minutes. On the final
RTL, before the upset flags were cut, both tasks had no failure up to step
59 when the run was stopped after 2 hours 55 minutes beside layout jobs.

That run was slow because of the upset checks that ``slx_ctl`` gained after
commit 5907d07 (the one-hot op register and the delta parity). The
sequencer reads the flag at the post check, so to show that both copies
leave it in the same cycle the solver had to prove the flag clear through
every update of both runs. The token check, the load word check and the
zero-flag clear add no flop and 16 AIG nodes. The prepared models of the
valid task compare as follows (yosys ``stat`` after the script of
``ct.sby``, and ABC after ``fold`` and ``strash``):

==========================  =====  ======  =====  =========
RTL and harness             Cells  Inputs  Flops  AIG nodes
==========================  =====  ======  =====  =========
Commit 5907d07              5,082  4,849   4,538  93,352
Final RTL, flags kept       6,074  4,853   4,542  94,564
Final RTL, flags cut        5,100  4,851   4,538  93,372
==========================  =====  ======  =====  =========

We timed the first steps of each set-up on one core, beside layout jobs,
and stopped every run by hand or by a limit. The table gives the solver
time in seconds at the end of each step, for the valid task unless stated.

===================================  ====  ====  ====  ====  ====  ==============
Set-up                               40    45    46    48    60    Last step done
===================================  ====  ====  ====  ====  ====  ==============
abc bmc3, commit 5907d07             32    74    85    112         59 in 269 s
abc bmc3, commit 301545b             21    67    105   149         49 in 158 s
abc bmc3, flags kept                 40    84    160   244         49 in 255 s
abc bmc3 -g (Glucose), flags kept    57    142   215               46 in 215 s
abc bmc3 -c (CaDiCaL), flags kept    201                           44 in 273 s
abc scorr then bmc3, flags kept      30    59    89    129         49 in 140 s
smtbmc yices, flags kept             63    157   180   265         48 in 265 s
smtbmc bitwuzla, flags kept                                        35 in 283 s
abc bmc3, flags cut                  39    71    79    100   278   79 in 877 s
abc bmc3, flags cut, errors task     25    59    69    83    210   76 in 582 s
===================================  ====  ====  ====  ====  ====  ==============

With the flags cut, bmc3 keeps the step times of commit 5907d07. With the
flags kept, no engine or option avoids the jump at step 46. Glucose,
CaDiCaL, yices and bitwuzla are slower than the default bmc3 from step 40
on, and ``scorr`` removes 238 flops in 40 s (not counted in the table) but
still shows the jump. Removing the load word check alone did not help
either (step 46 at 147 s). ``abc pdr`` on the model with the flags kept
proved no assertion in 300 s, and each one timed out in
frames 27 to 39 of every pass.

With the cut, ``scripts/formal.sh ct`` passed both tasks at depth 104 on
the final RTL. The two tasks ran side by side beside layout jobs, the valid
task in 2,190 s and the errors task in 1,780 s of wall time, with 3,701 s of
CPU and 0.78 GB in all.
As a check of the harness with the cut, a copy of ``slx_seq`` whose post
check also fails when the bit length of a0 is odd fails SameRelease at
step 42 after 44 s.

Ordering proofs
---------------

The ordering properties are checked by bounded proofs on two harnesses, one
per unit, because ``slx_ring`` and ``slx_cpl`` together were too large for
the time we had. The abort bound is proved by induction on the ring harness.
Both use two contexts, two credits per context and rings of two slots, so
sequence numbers count modulo 4. Every partner is a free input held to its
handshake rules by assumptions.

- ``order_cpl`` drives ``slx_cpl_reorder`` from a producer model that hands
  out sequence numbers in slot order and returns each one once, in any order.
  A slot is freed only when its record leaves. The record tag carries the
  context and sequence number, so a record read from the wrong entry is seen.
- ``order_ring`` drives ``slx_ring`` with one core. Software posts
  descriptors into free slots, the read DMA returns four beats per request in
  order, and a descriptor is valid or invalid at random. The core may stay
  busy for ever and its halt bit is free. Its stage takes an offer in the
  cycle it is made, as a free stage slot does. The read DMA and the error
  path answer within 2 cycles, the completion writer does so only for a
  context that is aborting, and a notice or failed record arrives only for a
  job that was taken.
- ``order_abort`` proves AbortEnds on the ``order_ring`` harness by
  k-induction, in two tasks. Task ``read2`` keeps the read DMA of
  ``order_ring``. Task ``read1`` has a read DMA that takes every request at
  once and returns a beat in every cycle while a request is open
  (``ReadLatency = 1``). The interface specification allows such a memory,
  and it keeps the bound short. The descriptor checks are a cut point, so
  any descriptor may be valid or invalid. The induction holds the invariants
  of the harness (``SLX_FV_INVARIANTS``) and the ``FORMAL`` invariants of
  ``slx_ring`` and ``slx_ring_fetched`` together with AbortEnds. The harness
  invariants count every reserved slot without a record exactly once, in the
  meta FIFO, the intake register, the fetch buffer, the dispatch or error
  output or the records owed by the completion writer. They also hold the
  indices to the ring, tie the meta FIFO to the request register and the
  open requests of the read DMA, and allow a stale eligible bit only in the
  cycle after a pick.

The properties sit in ``formal/slx_fv_order_cpl_props.sv`` and
``formal/slx_fv_order_ring_props.sv``. Each is written as an immediate
assertion under ``FORMAL`` and as concurrent SVA otherwise. The bind files
next to them add the SVA form to ``unit_cpl`` and ``unit_ring``, and every
top-level build binds it as well (``dv/top/slx_tb_bind.sv`` for the ring).

==============================  ==========  =================================================
Property                        Harness     Rule
==============================  ==========  =================================================
OutAccepted                     order_cpl   A record leaves only for an entry taken in
OutInOrder                      order_cpl   Records leave in sequence order per context
StoredPosted                    order_cpl   A stored expected entry is read within 4 ready
                                            cycles (NX + 5 in simulation, from the
                                            reorder term of the abort bound)
StoredReadInTurn                order_cpl   A ready stored entry is read within NX cycles
                                            with a post FIFO place left
Payload and drain               order_cpl   Each record carries its own tag, and every entry
                                            is out after 6 quiet cycles with ready held
PopInOrder                      order_ring  Descriptors leave the fetch buffer in sequence
                                            order per context
PopReserved                     order_ring  Each one has a reserved slot without a record
AbortEnds                       order_ring  ABORTING lasts under 43 cycles, or 27 with the
                                            one-cycle read DMA, proved in ``order_abort``
                                            (1,024 in ``unit_ring``, ``C + k*L`` in the
                                            top-level tests)
==============================  ==========  =================================================

The simulation form of StoredReadInTurn sits in ``slx_cpl_reorder`` itself,
so it also runs in every top-level test. Task ``credit2`` of ``order_cpl``
has two credits per context, which keeps at most four entries in flight,
too few for an in-order entry to meet a ready stored entry with one post
FIFO place left. Task ``credit4`` has four credits and a ring of four slots
for that case. The payload and drain checks need the
producer model, so they exist only in the harness. The unit tests bind the SVA form with the loose simulation
bounds, because their partners stall for longer than the proof allows.

The abort bound of the harness is worked out from the RTL. At most four
descriptors sit in the read path and the fetch buffer together, so all 16
beats of both descriptors of the aborted context and of two descriptors of
the other context can still be due when the abort is requested. The other
context's two jobs wait in the fetch buffer for the busy core, and that
context is aborted too, so they take the error output just ahead of the last
entry of the first context. With the one-cycle read DMA the longest abort
then runs as follows, in cycles after the abort request:

======  ==============================================================
Cycle   Event
======  ==============================================================
0       Abort request taken, ABORTING from cycle 1
15      Last beat of the second descriptor of the context
16      Descriptor in the intake register
17      Entry in the fetch buffer, two older aborted entries of the
        other context go to the error output first, 2 cycles each
21      Entry loaded into the error output, taken by cycle 23
24      Record owed, notice by cycle 25
26      Tail reaches the reserved index, abort done, ACTIVE at 27
======  ==============================================================

ABORTING lasts at most 26 cycles, so ``read1`` uses a bound of 27. The read
DMA of ``order_ring`` may leave a cycle between beats, so the last beat can
come at cycle 31 and the same sequence ends after 42 cycles of ABORTING,
which gives ``read2`` a bound of 43. The depths of 29 and 45 cover the
bounds, because a failing step longer than the bound must hold the start of
the abort. With the ``read1`` bound set to 26 by hand, the induction step
failed after 562 s on an abort of 26 cycles that follows this sequence
exactly, so the proof does reach its bound. ``read2`` was not run with a
lower bound. The step starts from any state that meets the invariants, so
the proof covers aborts that start at any cycle after reset. Such a state
may have all 16 beats due at once, which the one-cycle read DMA does not
allow from reset, so the longest ``read1`` abort reachable from reset can be
a cycle shorter. Both bounds are far inside ``C + k*L`` of the interface
specification for this configuration, whose C term alone exceeds 1,600
cycles.

===============  ================  ======  ==============================  ===============
Proof file       Engine            Depth   Result                          Target
===============  ================  ======  ==============================  ===============
order_cpl        abc bmc3          13      PASS in 37 s, both tasks        ``formal-ci``
order_ring       smtbmc yices      16      PASS in 7 s                     ``formal-ci``
order_abort      smtbmc yices      29, 45  PASS in 2,585 s and 1,753 s     ``formal``
order_pdr        abc pdr           none    cpl PASS in 1,033 s, ring       ``formal``
                                           TIMEOUT (see known issues)
===============  ================  ======  ==============================  ===============

``order_pdr`` runs ``abc pdr`` on the ``order_cpl`` harness (task ``cpl``)
and on the ``order_ring`` harness (task ``ring``) with every property of
each. The ring task keeps the read DMA of ``order_ring`` and asserts
AbortEnds with the bound of ``read2``, 43 cycles. The bound is set on the
command line of both files, so a change must be made in both.

Times are wall-clock for ``make formal-ci`` on one core of the build
machine, and for the two ``order_abort`` tasks (k-induction) with the base
case and induction step of each on two cores. ``credit4`` fails
StoredReadInTurn at step 8 on a copy of ``slx_cpl_reorder`` whose bypass
ignores ready stored entries. ``make ci`` runs ``make formal-ci``, which also holds the ring
step, ``ctl_upset`` and the shift, zero-detect and algebra proofs. As a check of the harness, a copy of ``slx_cpl_reorder`` that never
clears a present bit after its read fails ``order_cpl`` at step 11.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults of the RTL, drawn by
``scripts/mutants.py`` with ``shuf`` from the lines of logic of each unit,
half in control units and half in datapath units, with the fault picked from
a fixed list of operators. ``make mutants`` applies each row to a copy of the
tree and runs the check named in the row, and the row passes when that check
fails. Later draws only add rows, taken with ``--changed-since`` from the
lines changed since the draw before, so their split by role follows the
changed lines. Rows m54 to m59 are all in control units (``slx_cpl`` and
``slx_seq``), because no datapath line changed in that interval. Row m60
was drawn in the same way from a changed line of ``slx_ring``. Rows m61 to
m70 come from the lines of the key result timeout in ``slx_key``,
``slx_cpl`` and ``slx_regs``. Row m68 (the KEY_ABANDONED counter) is run
against ``top_key_out_stuck_c1_w64``, because ``top_regs_c1_w64`` sees the counter
only at reset.
A row whose line no longer holds its old text leaves the table. Rows
m08 (``slx_regs``) and m16 (``slx_stage``) left it this way, because the halt
bit is now kept per core and the staging read enables are built per slot,
and m41 (``slx_key``) and m66 (``slx_cpl``) left it when the result timeout
changed the valid of the key result stream and the cut flag of the slots.

A row that no check kills passes only with an equivalence proof in the
proof column or a reason in the waiver column. No row is waived at present.
The survivors m01, m04, m06, m22 and m70 are proved equivalent to the RTL.
``make ci`` runs each proof as a check of its own (``mutant_proof_m01`` and
so on, from ``make mutant-proofs``) before ``make mutants``, and a survivor
with a proof passes only when its proof passed in the same run. ``make
mutants`` alone runs the proof of such a row itself. A change to
``slx_ctl``, ``slx_cpl``, ``slx_chk`` or ``slx_key`` that breaks an
equivalence therefore fails both the proof check and the row.

Each proof is a miter of the unit against its mutated copy, with the two
driven by the same free inputs and every output compared in every cycle.
Both copies are reset in the first cycle, and ``slx_chk`` is also cleared,
as the core does after every reset. Invariants that tie the
registers of the two copies together are proved along with the outputs, so
every proof is unbounded. The m04 line is in ``slx_cpl_writer``, whose slot
outputs to the result slots differ between the copies while their release
and read enables are low. Its miter therefore compares two copies of
``slx_cpl``, and ``scripts/mutant_proofs.sh`` builds the second one around
the mutated writer.

====  =========  =====  ======================================  ============
Row   Unit       W      Engine                                  Time
====  =========  =====  ======================================  ============
m01   slx_ctl    8      smtbmc yices, induction                 11 s
m04   slx_cpl    64     smtbmc bitwuzla, induction              16 s
m06   slx_ctl    8      smtbmc yices, induction                 12 s
m22   slx_chk    64     abc ``lcorr``, ``scorr`` then ``pdr``   127 to 167 s
m70   slx_key    any    smtbmc yices, induction                 5 to 9 s
====  =========  =====  ======================================  ============

Times are wall-clock on one core of the shared build machine, for ``make
mutant-proofs`` (m01 and m06), ``scripts/mutant_proofs.sh m04`` and m70, and
``taskset -c 0 scripts/mutant_proofs.sh m22``. In the ``slx_ctl`` miter, a
set zero-seen flag always comes with a hold in flight and the lagged zero
flag set, which force the hold without it. In the ``slx_chk`` miter, every
register without a reset starts at zero so that ``lcorr`` and ``scorr`` can
merge the registers the two copies share. This is safe because the first-cycle clear overwrites them before
they reach an output. The resolver registers are tied only in the states
that read them. After the first cycle a reset or clear reaches both copies
only while four more free inputs are all set. Every input sequence is still
possible, but the random simulation of the prover no longer clears the state
every other cycle. Together with ``lcorr`` this cut the proof from 118 s to
37 s of CPU. W = 64 is the smallest build width, and ``slx_chk`` is the same
at every W up to 126.

The ``slx_cpl`` miter is built with one core and two contexts. Its
invariants hold every register of the two copies equal, except the slot
field of a record in the issue register, the job FIFO and the pending beat
register of the writer. They also keep every core number at zero, because a
core number past the build's reads undefined bits, which the prover could
set apart in the two copies. Registers and memories without a reset start
at zero, as in the ``slx_chk`` miter, and the memories are mapped to
registers first so that their words start at zero too. The induction closes
in one step with bitwuzla. The same induction with yices had not finished
after ten minutes.

The ``slx_key`` miter is built with two cores and two contexts, and it also
passes with one core. Every register of the two copies is held equal,
except the result packet timer (``out_timer_q``), which is equal while a
packet is open. A closed packet reloads the timer in every cycle and never
reads it, and the open flag resets to zero. Registers and memories without
a reset start at zero, as in the ``slx_cpl`` miter, and the induction
closes in one step with yices.

As a check of the harness, faults that change the results were run through
the same miters. A zero-seen flag that is also set on READ_AB breaks
the ``slx_ctl`` invariants in the induction step, a delta register reset to all
ones fails the ``slx_ctl`` base case, and a ``k_shift`` of two instead of one
fails the ``slx_chk`` miter. On the current miter, that fault and a field 0
that is never expected fail after 113 s and 64 s of CPU (``sby`` on copies
of the m22 proof file). A writer that gives a result job the other slot
(line 237 of ``slx_cpl_writer`` with the slot inverted) breaks the
``slx_cpl`` invariants in the induction step, and a BMC of that miter
without its invariants finds ``res_slot_ready_o`` apart at step 13.
In the ``slx_key`` miter, a timer reloaded with two less than the timeout,
or decremented by two, breaks the timer invariant in the induction step,
and a BMC without the invariants finds ``res_ready_o`` apart at step 4.
Dropping the words of a packet that has not expired fails the
``res_drop_o`` comparison in the induction step.

The runner keeps each row to the work that its check needs:

- A check that the same make invocation has already run on the unmutated
  tree stands as the baseline of its rows. ``make results-clear`` writes an
  invocation ID beside ``build/results.txt``, and the recorded results are
  used only when that ID matches the one passed to the runner. Otherwise, as
  with ``make mutants`` alone, the baseline runs in a fresh copy first.
- A core row runs only its own vector run (``scripts/core_tests.sh
  core_SET_MODE``), which writes that vector set and builds that width
  alone.
- The copy starts with the unmutated build of the testbench, timestamps
  kept. Verilator rewrites every output file, so the runner hands its build
  step a make wrapper that first restores the timestamp of each file whose
  text did not change. Only the C++ that the mutant changed is compiled
  again. Nothing is restored when the Verilator command line differs from
  the unmutated build's. A row is built with coverage on when its seed was,
  so the coverage builds of ``make ci`` serve as seeds.
- The one-core W = 64 top-level testbench, which every top-level row
  rebuilds, is compiled in eight groups instead of one, so a mutant
  recompiles about an eighth of its code.

Rows run longest first, ``JOBS`` at a time.
