Top-level test plan
===================

The top-level testbench (``dv/top``) drives ``slx_top`` through its two bus
ports. It is written in plain SystemVerilog classes and runs under Verilator
with assertions on and with every register and RAM started from random
contents. The key port is tied off, and any request on it fails the test.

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
- The top module checks that no ready or valid output is high during reset or
  in the first cycle after ``rst_ni`` rises, and that RREADY and BREADY stay
  high afterwards.

Expected values come from the Python reference model. ``dv/top/top_vectors.py``
writes the job set of a test as a vector file before the run and checks every
line against ``math.gcd``, ``pow(x, -1, m)`` and the Bezout identity in exact
integers. Descriptor checks are predicted by the testbench from the
specification. Every test ends with ``TEST name PASS`` or ``TEST name FAIL``
and the first error, and a watchdog fails a test that hangs.

Tests and cover points
----------------------

=================================================  ==============  ==========================================================
Feature or rule                                    Test            Cover point
=================================================  ==============  ==========================================================
Job flow from doorbell to record                   smoke           XGCD and INV, fast and constant-time
Register map, reset values, refused accesses       regs            unmapped, RO, partial strobe, misaligned base, lock
Corner operands                                    directed        a0 = b0, a0 = 1, all ones, power of two up to 2^(w-1)
Random jobs over contexts with stalls              random_jobs     4 contexts, mixed ring sizes and weights, 48 jobs
Zero operands, bits above w, both even             bad_operands    each in both modes and opcodes, RANGE_ERROR over zero
Descriptor checks and their order                  bad_desc        every field of the table, four precedence pairs
Operand and descriptor read errors                 read_errors     first, middle and last beat, SLVERR and DECERR
Result and record write errors                     write_errors    first and last beat, record error enters ERROR
Doorbell and completion-head rules                 bad_doorbell    out of range, backwards, past S, full ring, in flight
Full completion ring stalls only its context       cq_full         Sc = 2 full while another context completes 10 jobs
Abort with jobs in the core and staged             abort           one running, one staged, unfetched queue skipped
Reset in traffic and access right after            reset_traffic   two rounds, write and read in the first cycle after
Swap of an even b0 undone (review finding 2)       finding2        XGCD(3,4), XGCD(3,8), INV(3 mod 8), random even b0
Shared storage does not stall others (finding 4)   finding4        long constant-time job and 12 invalid descriptors
Constant-time cycles and AXI sequence              ct_compare      zero, not invertible, bits above w, power of two
Sustained load, core occupancy (``make perf``)     sustained       8 contexts x 16 jobs, W = 1,024, two cores
Debug window permission and halt bit               debug_regs      strap set, halt bit read back, refused under lock
=================================================  ==============  ==========================================================

Tests run at W = 64 with one core. Seven of them run again at W = 256, where
operands have middle beats, the reset sweep outlasts the first doorbell and a
constant-time job is long enough to overlap another context. ``finding4``
runs at W = 256 only. ``dv/top/tests.list`` holds one run per line as the test
name and the build width.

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

Core and unit tests
-------------------

The core testbench (``dv/core``) runs the model's vector files against
``slx_core`` alone. All 65,536 pairs at W = 8 run in both modes and with
aborts, and seeded and corner sets run at W = 16, 64 and 256 with random
backpressure, constant-time cycle checks, aborts, resets, and an upset of u
after the reduction that must cause a flagged rerun (one upset) or FAULT
(an upset in both runs). At W = 1,024 the
corner set and 20 constant-time random pairs run. ``unit_red_loop`` runs
every W = 8 pair through ``slx_red`` and ``slx_ctl`` with the proof
properties bound in as concurrent assertions. The ring, DMA, completion,
staging and FIFO units have their own testbenches under ``dv/unit``.

Coverage
--------

``make coverage`` builds the unit testbenches, the core testbench at W = 16
and the top-level testbench at W = 64 with two cores, all with Verilator line
coverage (``--coverage-line``, which also counts every arm of an ``if`` or
``case`` as a point), into ``build/coverage``. It runs this subset:

- the six unit testbenches of ``make test`` and the key unit testbench;
- the W = 16 corner set in fast mode, with aborts, with resets, with one and
  two upsets (also at the result port) and with secret aborts, and the W = 16
  random set in constant-time mode;
- every W = 64 top-level test of ``dv/top/tests.list`` except ``finding2``.

The data files are merged with ``verilator_coverage``, and only points in
``rtl/`` count. Line and branch points are reported apart, and the target
fails if either is below 90%. A point can be left out only by a line of
``dv/coverage/exclusions.txt``, which names the file or the file and line,
then the reason. Any failed run, missing data file or unparsed line of the
merged report fails the target, and so does an RTL module with no coverage
data that is not excluded.

``make coverage`` gave these figures on the current RTL, with the five
exclusions of ``dv/coverage/exclusions.txt``:

========  ======================  ======
Points    Covered                 Target
========  ======================  ======
Lines     2,366 of 2,433 (97.3%)  90%
Branches  8,035 of 8,774 (91.6%)  90%
========  ======================  ======

Line points are merged over instances, but branch points are counted once
per instance, as the merged report lists them. Most missed branch points are
in ``slx_stage``, ``slx_fifo`` and ``slx_seq``, and
``build/coverage/missed.txt`` lists every one.

With every testbench already built, ``make coverage`` takes about 25 seconds
on three cores. A first build takes much longer, mostly for the top-level
testbench, whose coverage build took over half an hour on a loaded 8-core
machine.

The cover points of the table above are not yet written as covergroups.

Planned tests
-------------

These cases wait for the key unit and the debug logic. Their rules are in the
interface specification already.

====================================================  ==================  ===================================================
Case                                                  Test                Expected
====================================================  ==================  ===================================================
Three secret jobs open, A's final word lacks last     key_framing         A ends KEY_ERROR, B and C complete with their own
                                                                          words (routed by ID)
Key manager accepts requests and sends no words       key_timeout         Each job ends KEY_ERROR after KEY_TIMEOUT, its slot
                                                                          is freed, other contexts keep completing
Abort of a context with secret jobs waiting on words  key_abort           ABORTED records, late words with those IDs dropped
Two secret jobs on one handle on two cores, one       key_result_id       One result packet per request, each with its ID,
aborted                                                                   status only for the aborted one
Secret INV with k = 0 and with gcd(k, n) = 3          key_status          Record reads DONE with zero iterations, the status
                                                                          goes on the key result stream only
Reset in a secret job, then debug readout             key_reset_sweep     Cleared state, next secret job correct
Halt, then a secret job, lock, strap drop, abort      debug_halt          Core resumes, no secret job on a halted core
====================================================  ==================  ===================================================
