Interface specification
=======================

Salamanca-XGCD computes the extended GCD of two integers and the modular
inverse. Software places 64-byte descriptors in per-context submission rings
in host memory and writes a doorbell. The engine fetches each descriptor,
reads the operands over its AXI4 master, computes, writes the result, and then
writes a 16-byte completion record into the context's completion ring. Secret
jobs take their operands from the key manager and return their results to it,
and their values never pass the AXI master or the register port.

This document is the reference for everything seen at the ports. The
arithmetic is defined in the reduction algorithm note (``algorithm.rst``),
which gives the exact results, iteration counts and ``N_ct(w)``.

Parameters
----------

============  =====================  =======  ==========================================
Parameter     Range                  Default  Meaning
============  =====================  =======  ==========================================
W             64..2048, multiple 64  1024     Largest declared width, in bits
NUM_CORES     1..4                   2        Reduction cores
NUM_CTX       1..16                  8        Job-queue contexts
CreditJobs    2..64                  4*NC     Accepted, uncompleted jobs per context (J)
============  =====================  =======  ==========================================

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

==============  ===  =====  ====================================================
Port            Dir  Width  Description
==============  ===  =====  ====================================================
clk_i           in   1      The only clock. AXI, key port and core all run on it
rst_ni          in   1      Asynchronous active-low reset, released synchronously
debug_en_i      in   1      Debug-enable strap, synchronized inside (two flops)
irq_o           out  1      Level interrupt
==============  ===  =====  ====================================================

Register port (AXI4-Lite slave)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``s_axil_awvalid_i``, ``s_axil_awready_o``, ``s_axil_awaddr_i[11:0]``,
``s_axil_wvalid_i``, ``s_axil_wready_o``, ``s_axil_wdata_i[31:0]``,
``s_axil_wstrb_i[3:0]``, ``s_axil_bvalid_o``, ``s_axil_bready_i``,
``s_axil_bresp_o[1:0]``, ``s_axil_arvalid_i``, ``s_axil_arready_o``,
``s_axil_araddr_i[11:0]``, ``s_axil_rvalid_o``, ``s_axil_rready_i``,
``s_axil_rdata_o[31:0]``, ``s_axil_rresp_o[1:0]``.

- Accesses are 32-bit. Address bits 1:0 are ignored. A write with
  ``wstrb`` other than ``4'hF`` is refused with SLVERR and changes nothing.
- A write takes its address and data on AW and W, which may arrive in any
  order. The engine has at most one write and one read in progress and
  answers each with one response. Reads and writes are independent, except
  that a read issued after a write's B response sees the write's effect.
- A write is performed in the cycle after the later of its AW and W
  handshakes, and ``s_axil_bvalid_o`` rises in the next cycle. Writes of
  SQ_TAIL, CQ_HEAD and DBG_CTRL are performed and answered one cycle later.
  A read returns the value a register holds in the cycle after its AR
  handshake, and ``s_axil_rvalid_o`` rises in the next cycle, except for the
  debug data read described under State readout.
- An access to an unmapped address answers SLVERR (reads return zero).
- Every refused access answers SLVERR and has no effect.

Memory port (AXI4 master)
~~~~~~~~~~~~~~~~~~~~~~~~~

Channels AW, W, B, AR and R with prefix ``m_axi_``: ``awid[3:0]``,
``awaddr[63:0]``, ``awlen[7:0]``, ``awsize[2:0]``, ``awburst[1:0]``,
``awcache[3:0]``, ``awprot[2:0]``, ``wdata[127:0]``, ``wstrb[15:0]``,
``wlast``, ``bid[3:0]``, ``bresp[1:0]``, and the same for AR and R with
``rdata``, ``rresp`` and ``rlast``, each channel with ``valid`` and
``ready``.

- Bursts are INCR with ``size = 4`` (16 bytes), at most 16 beats, and never
  cross a 4 KiB boundary. Every address is 16-byte aligned.
- ID 0 is used for every read and write, so the memory returns responses in
  order. ``cache = 4'b0011`` and ``prot = 3'b000``.
- At most eight read bursts and eight write bursts are outstanding.
- Write strobes are all ones. W beats of a burst follow its AW in order, and
  W may run ahead of AW by at most one burst.
- RREADY and BREADY are held high outside reset. SLVERR and DECERR are
  accepted on any beat.

Key port
~~~~~~~~

The key port has a request channel and two 64-bit streams. Every channel is
valid/ready.

=====================  ===  =====  ============================================
Port                   Dir  Width  Description
=====================  ===  =====  ============================================
key_req_valid_o        out  1
key_req_ready_i        in   1
key_req_id_o           out  4      Request ID, unique among open requests
key_req_handle_o       out  32     Key handle from the descriptor
key_req_words_o        out  6      Words per operand, ``ceil(w/64)``
key_in_valid_i         in   1      Operand stream
key_in_ready_o         out  1
key_in_id_i            in   4      ID of the request the word answers
key_in_data_i          in   64
key_in_last_i          in   1      Final word of the request
key_in_error_i         in   1      The key manager cannot supply this request
key_out_valid_o        out  1      Result stream
key_out_ready_i        in   1
key_out_id_o           out  4      ID of the request the result answers
key_out_data_o         out  64
key_out_last_o         out  1      Final word of the packet
key_out_status_o       out  8      Job status, the same on every word
=====================  ===  =====  ============================================

Normal operation
^^^^^^^^^^^^^^^^

The engine sends one request for every secret job that reaches a staging
slot. Several requests can be open at once, at most one per staging slot,
that is ``2*NUM_CORES``. The key manager answers each request with exactly
``2*ceil(w/64)`` words carrying the request's ID, first ``a0`` from word 0
upward, then ``b0``, with ``last`` on the final word only. Words of different
requests may interleave in any order. A request's words may start in the
cycle after its handshake. A word accepted in that cycle or earlier is
dropped as a word for an ID that is not open, so the key manager must not
present a word before it has accepted the request. A word stays on the
stream, with its ID, data, ``last`` and ``error`` unchanged, until it is
accepted. The engine accepts one operand word per cycle and sends one result
word per cycle. ``key_in_ready_o`` can be low in any cycle, for example while
the staging slot that a word is for writes an operand beat from memory, so
the key manager must not rely on when it is high.

- An ID is taken from the free IDs when the request is issued, and it
  returns to them at the handshake of the last word of the request's result
  packet, or when that packet is abandoned (see Result timeout). A request
  can carry it again from the second cycle after that handshake. The ID of a withdrawn request returns, without a packet, when
  its job's result has passed the engine's packet path. A request never
  appears on ``key_req`` with an ID that was on ``key_in_id_i``, with
  ``key_in_valid_i`` high, in the cycle before.
- A request whose words all arrive without ``error`` and with ``last`` on
  the final word only is served. Accepted words wait in a two-word buffer,
  which passes them on in order, at most one per cycle. A word leaves in
  the first cycle after its handshake in which no older word is waiting and
  the buffer does not hold it. The buffer holds its oldest word in every
  cycle in which the staging unit of that word's core takes an operand beat
  from memory. A served request ends in the cycle in which its final word
  leaves this buffer, before its result packet. From then on it no longer
  times out, and every further word with its ID is dropped as given under
  Errors, timeout and abort. Its ID stays in use until its packet has been
  sent.
- The end of a served request is not seen at the ports. The key manager
  learns of it from the result packet, as for every request, and the job's
  record is posted after the packet unless the job's context is aborting.
- Every request that the key manager accepted gets exactly one result packet
  with its ID, which is sent whole or abandoned at its deadline. A packet is sent when the job's result leaves its result
  slot. An ABORTED job takes no slot, and its packet is sent after the job
  leaves the core, or after it leaves staging when it is cancelled there. A
  secret job that never had a request accepted sends no packet. Packets of
  different requests may go out in any order, and the words
  of one packet are never interleaved with those of another.
- A job that ends with DONE or NOT_INVERTIBLE returns its result fields as
  64-bit words in the memory layout below, ``F/8`` words per field. Every
  other outcome sends a status-only packet. It is one word of zero data for a
  fast job, and for a constant-time job it has the full length of a DONE
  result with zero data. ``key_out_status_o`` carries the job status, the same
  on every word of the packet, including ZERO_OPERAND, RANGE_ERROR and
  NOT_INVERTIBLE.

=========================  =====================  ==============================
Outcome                    Packet length (words)  Data
=========================  =====================  ==============================
DONE, NOT_INVERTIBLE       ``k*F/8``              Result fields
Any other status, fast     1                      Zero
Any other status, ct       ``k*F/8``              Zero
=========================  =====================  ==============================

``k`` is 3 for XGCD and 1 for INV. A job token upset at handoff is the one
exception, with a one-word packet (see the outcome of each bad input).

Errors, timeout and abort
^^^^^^^^^^^^^^^^^^^^^^^^^

- A request ends with KEY_ERROR when one of its words has ``error`` set, when
  ``last`` is set on a word before the final one, when the final word lacks
  ``last``, or when it times out. Only the job that owns the ID is affected.
- A request times out in cycle ``r + KEY_TIMEOUT``, with the value that
  KEY_TIMEOUT holds in cycle ``r - 1``, where ``r`` is the first cycle with
  ``key_req_valid_o`` high, unless its final word has left the word buffer
  by cycle ``r + KEY_TIMEOUT - 1``. Every word of the request that has not
  left the buffer by cycle ``r + KEY_TIMEOUT - 1``, the final word included,
  and every word taken later is then dropped and counted. A
  final word accepted in the last cycles before the timeout can therefore
  still end the request with KEY_ERROR.
- An abort of the owning context ends an open request at once, and the job
  ends as ABORTED within the abort bound whether or not the key manager
  answers. An abort that comes after a served request has ended does not
  change the request. The job then ends as ABORTED when it has not yet
  taken a result slot, and sends a status-only packet.
- An abort never cuts a result packet. A packet that has started on
  ``key_out`` is sent whole unless it reaches its deadline, as given under
  Result timeout.
- A record of an aborting context waits for no result packet, neither one
  of another context nor one of its own, except that a record whose own
  packet has been cut waits for the discard and the slot clearing (see
  Result timeout). The packet of an ABORTED job, and
  the packet of any secret job whose context is aborting, may go out after
  the job's record and after the context has left ABORTING. An abort
  therefore ends within the abort bound however long ``key_out_ready_i``
  stays low, also while its own ABORTED packets wait behind a held packet.
  Each such packet is still sent or abandoned exactly once, and its ID is
  not issued again before that. The record of any other secret job waits
  for its own packet, which can wait behind another context's packet. For
  this rule the state is taken one cycle late, so a context counts as
  aborting from its second cycle in ABORTING through the first cycle after
  it.
- A request that has ended is closed. Words that arrive later with its ID
  are accepted and dropped, as is every word whose ID belongs to no open
  request. Each dropped word increments KEY_DROPPED (offset 0x024, RO,
  wraps at 2^32). For a served request this covers a word presented after
  the final one, before or after its packet has started, so such a word
  never reaches the job.
- The key manager learns that a request has ended from its result packet.
  It must present no new word for the request from the cycle after the
  final word of that packet is accepted, or from the cycle ``d`` in which
  the packet is abandoned. A word that it presented in that
  cycle or earlier stays on the stream until it is accepted, and is then
  dropped and counted. The ID is not issued again while that word waits, so
  a word of an ended request is never taken as a word of a later request
  with the same ID.
- A request that ends by abort or timeout while ``key_req_valid_o`` is still
  high and not yet accepted is withdrawn: ``key_req_valid_o`` falls without
  ``key_req_ready_i``. After a timeout it is low in cycle
  ``r + KEY_TIMEOUT + 1``. A withdrawn request was never sent and gets no
  result packet. This and the abandoned result packet below are the only
  cases in which a valid output of the engine falls before its ready.
- KEY_ERROR and ABORTED jobs do not run. A constant-time guarantee is stated
  only for jobs that see neither, and whose result packet is not abandoned.

Result timeout
^^^^^^^^^^^^^^

KEY_TIMEOUT also limits how long a result packet may wait for the key
manager. Let ``f`` be the first cycle in which ``key_out_valid_o`` is high
for the packet's first word, and let ``d = f + max(KEY_TIMEOUT, 1)``, with
the value of KEY_TIMEOUT in cycle ``f``. The first word is offered for at
least one cycle, so the key manager always sees the packet start.

- A packet whose final word is accepted in cycle ``d - 1`` or earlier is
  sent normally.
- Otherwise the packet is abandoned. ``key_out_valid_o`` is low in cycle
  ``d`` without ``key_out_ready_i``, and no further word of the packet is
  offered. Once the first word has gone out, the words of the packet follow
  at one per cycle whenever the key manager takes them, so the packet is
  never short of a word before ``d``. While the rest of the packet is
  discarded, ``key_out_data_o`` reads zero.
- The words of the packet not accepted by cycle ``d - 1`` are discarded
  inside the engine, one per cycle, the first in cycle ``d``. With ``n``
  words left, the final one is discarded in cycle ``d + n - 1``. The ID
  returns to the free IDs in that cycle, as it does at the handshake of a
  final word, and a request can carry it again from cycle ``d + n + 1``.
- The job's result slot is then cleared as after any secret packet, and the
  job's record is posted after the clearing. A record that would read DONE
  reads KEY_ERROR, and FAULT is kept. The status-only packets of ABORTED
  jobs and of jobs cancelled in staging are abandoned in the same way, and
  their records are unchanged.
- While the job's context is aborting, its record is not held for the
  packet and can be taken for posting before the cut. It then reads DONE
  although the packet is later cut. From cycle ``d + 1`` on it waits for
  the clearing and reads KEY_ERROR. Either status can therefore be seen for a
  secret job whose context was aborting while its packet was cut, and
  exactly one record is posted in both cases.
- KEY_ABANDONED (offset 0x028, RO, wraps at 2^32) counts abandoned packets.
  It increments one cycle after the final word of the packet is discarded.
- The key manager must drop the words that it has taken of an abandoned
  packet and must not use them. It sees the cut as ``key_out_valid_o`` low
  in a cycle after the packet's first word was offered and before its final
  word was taken, whatever ``key_out_ready_i`` is. The next word on
  ``key_out`` belongs to another packet, and the ID of the cut packet next
  appears on a new request.
- An abort does not cut a packet, but the timeout cuts a packet of an
  aborting context as well.

Result slots
^^^^^^^^^^^^

Each core hands its results to the completion unit through two result
slots. A result other than ABORTED takes a slot before the core writes its
first word. It frees the slot when its data has been read out for the
result write, when its record is posted without a write, or when its packet
has been sent and the slot cleared. The slots are seen at the ports as
follows.

- At most two results of one core wait to be drained. While both slots of
  a core are taken, the core holds its next result (DBG_STATUS state SLOT)
  and takes no further job from staging. The staging slot of the held job
  is freed only when its result is handed over, and the other staging slot
  can still fill.
- When both slots of a core wait for the same exit (result write, record
  without a write or packet), the older goes first. A slot that has to wait
  does not hold up the other, so the results of one core can be written or
  sent in another order than the core finished them. Records
  still follow the submission order of their context.
- One packet is sent at a time. While a packet is held on ``key_out``,
  every other secret result waits in its slot. The status-only packets of
  ABORTED jobs and of jobs cancelled in staging take no slot and wait
  inside the engine.
- A core whose two slots both hold secret results cannot hand over its
  next result while a packet is held on ``key_out``. The core and the jobs
  staged on it wait, public jobs of other contexts included, until a slot
  is freed. A job of an aborting context is not held, because it ends as
  ABORTED. Public results already in a slot are still written, and their
  records are posted.
- The wait is bounded by the result timeout. When a packet ends, the next
  one is taken from the status-only packets and the result slots in turn,
  and the cores take turns among the slots. So at most ``2*NC`` packets,
  the one on ``key_out`` included, end before a given core's older secret
  slot has sent its packet. Each packet holds the key result stream for at
  most ``T + P + 6`` cycles from the end of the packet before, where
  ``T = max(KEY_TIMEOUT, 1)`` and
  ``P = 6*ceil((W + 2)/128)`` is the longest packet in words. The
  slot is then cleared in ``3*ceil((W + 2)/128) + 1`` cycles. A core that
  holds its result for want of a slot therefore hands it over at most
  ``2*NC*(T + P + 6) + 3*ceil((W + 2)/128) + 8`` cycles after the
  wait began, however long ``key_out_ready_i`` stays low. To this come 16
  cycles for every write burst that the completion unit issues in that
  time, because a cleared slot is freed when its record is taken for
  posting, and result writes go first.

Secret records
^^^^^^^^^^^^^^

A secret job's record is posted in order with the other records of its
context. Its status is DONE, KEY_ERROR, ABORTED or FAULT, and its iteration
count is zero. No operand word, intermediate value or result word of a secret
job is ever seen on the AXI master or read through the register port.

Zeroization
^^^^^^^^^^^

Every unit that held a secret job's values clears them after the job,
however it ended. The next job that would use that storage waits for the
clearing.

=============================  ========================================  =========================
Storage                        Starts                                    Cycles
=============================  ========================================  =========================
Staging slot                   The cycle after the core releases it      ``ceil(W/128) + 1``
Result slot                    The cycle after its last word is read     ``3*ceil((W+2)/128) + 1``
                               out for the key port
Core registers, CPA, checker   Before the core hands its result on       ``Z_core``
=============================  ========================================  =========================

A staging slot takes no new job and a result slot takes no new result until
their clearing ends. The record of a secret job is posted after its result
slot is cleared, except while its context is aborting and the packet has
not been cut. An ABORTED job takes
no result slot, so nothing is cleared for it there. Because all three counts depend only on W, a constant-time
secret job keeps a cycle count that depends only on opcode, declared width
and the timing of the key manager.

Reset
-----

``rst_ni`` resets the whole engine. There is no other reset.

- While ``rst_ni`` is low and at the first three rising edges of ``clk_i``
  after it rises, no port accepts a transfer: every ready output is low and
  every valid output is low. Two of these edges release the reset
  synchronizer and the third is the quiet cycle after the release. The
  AXI4-Lite port can accept its first transfer at the fourth edge.
- Control state returns to its reset value. Datapath registers and RAMs keep
  their contents. The engine then clears the core, staging, result and
  checker storage. Until this sweep ends, ``STATUS.ready`` reads 0, no job is
  dispatched and the debug window answers SLVERR. Register accesses and
  doorbells are accepted during the sweep and take effect afterwards. The
  sweep lasts at most 4,096 cycles.
- A burst or key transfer cut by reset cannot be resumed, so the AXI memory
  and the key manager must be reset with the engine. This is an integration
  requirement.

Register map
------------

All registers are 32 bits. RW registers read back what was written, RO
writes are refused, W1C clears the bits written as 1, W1S sets them. Bits
outside a register's fields read 0 and are ignored on write. IRQ_MASK holds
all 32 bits, those of contexts at or above NUM_CTX included.

Global registers
~~~~~~~~~~~~~~~~

======  =============  ======  ===========  ========================================
Offset  Name           Access  Reset        Fields
======  =============  ======  ===========  ========================================
0x000   ID             RO      0x534C5847
0x004   CONFIG         RO      build        [11:0] W, [14:12] NUM_CORES-1, [19:15]
                                            NUM_CTX, [26:20] CreditJobs, [31:28]
                                            release (1)
0x008   CTRL           W1S     0            [0] lock. Set by writing 1, cleared only
                                            by reset
0x00C   STATUS         RO      0            [0] ready (sweep done), [1] debug
                                            permitted by strap, lock and sweep,
                                            [2] strap, [3] lock
0x010   IRQ_STATUS     W1C     0            [15:0] completion per context, [31:16]
                                            error per context
0x014   IRQ_MASK       RW      0            Same layout, 1 enables
0x018   COAL_COUNT     RW      1            [7:0] completions per interrupt event,
                                            0 counts as 1
0x01C   COAL_TIMEOUT   RW      0            [15:0] cycles from the first unreported
                                            completion, 0 disables the timer
0x020   KEY_TIMEOUT    RW      0x00100000   Cycles a key request may stay open,
                                            and a result packet may wait for its
                                            final word
0x024   KEY_DROPPED    RO      0            Key operand words accepted and dropped
                                            because their ID had no open request
0x028   KEY_ABANDONED  RO      0            Result packets abandoned at their
                                            deadline
0x030   JOBS_DONE      RO      0            Records whose write was answered OKAY
0x034   JOBS_ERROR     RO      0            Records with a status other than DONE
                                            whose write was answered OKAY
0x038   FAULTS         RO      0            Records with status FAULT whose write
                                            was answered OKAY
0x03C   RERUNS         RO      0            Records with the rerun flag whose
                                            write was answered OKAY
0x040   CYCLES         RO      0            Free-running cycle counter
0x044   BUSY0..3       RO      0            Busy cycles of core 0..3 (0x044+4*c).
                                            BUSYc of a core at or above NUM_CORES
                                            reads 0
======  =============  ======  ===========  ========================================

Counters wrap at 2^32. Writes to them are refused.

BUSYc counts the cycles in which core c is in any state other than SWEEP and
IDLE (the DBG_STATUS codes). A busy cycle is added to the register two cycles
after it, which is one cycle later than the same cycle is added to CYCLES.

Context registers
~~~~~~~~~~~~~~~~~

Context ``c`` occupies ``0x100 + 0x40*c`` to ``0x13F + 0x40*c``. Contexts at
or above NUM_CTX are unmapped.

======  ==========  ======  =====  =============================================
Offset  Name        Access  Reset  Fields
======  ==========  ======  =====  =============================================
0x00    SQ_BASE_LO  RW      0      Submission ring base, 64-byte aligned
0x04    SQ_BASE_HI  RW      0
0x08    CQ_BASE_LO  RW      0      Completion ring base, 16-byte aligned
0x0C    CQ_BASE_HI  RW      0
0x10    RING_SIZE   RW      0      [3:0] log2 submission entries, [11:8] log2
                                   completion entries, each 1 to 12
0x14    SQ_TAIL     RW      0      [15:0] doorbell, submission tail
0x18    SQ_HEAD     RO      0      [15:0] submission head
0x1C    CQ_HEAD     RW      0      [15:0] completion head
0x20    CQ_TAIL     RO      0      [15:0] completion tail
0x24    CTX_CTRL    RW      0      [0] enable, [1] abort (W1S, reads 1 while
                                   aborting), [2] drain, [11:8] weight
0x28    CTX_STATUS  RO      0x4    [1:0] state, [2] idle, [31:16] jobs accepted
                                   and not completed
======  ==========  ======  =====  =============================================

The state field reads 0 DISABLED, 1 ACTIVE, 2 ABORTING, 3 ERROR. Indices
count modulo twice the ring size, so an index is valid when it is below
``2*S``, and ``tail - head`` modulo ``2*S`` is the fill level.

Configuration rules:

- SQ_BASE, CQ_BASE and RING_SIZE can be written only while the context is
  DISABLED. Otherwise the write is refused. A base with the low address bits
  set is refused.
- Writing CTX_CTRL.enable from 0 to 1 is refused unless RING_SIZE holds valid
  sizes. Enabling clears SQ_TAIL, SQ_HEAD, CQ_HEAD and CQ_TAIL and moves the
  context to ACTIVE.
- Clearing enable is refused unless the context is idle. It moves the
  context to DISABLED from any state.
- With CTRL.lock set, a CTX_CTRL write that changes enable or weight of a
  context that is not DISABLED is refused. A write that leaves both
  unchanged is not refused. Every debug window access is refused.
  Doorbells, completion heads, abort and drain still work.

Doorbell and completion head rules:

- A write of SQ_TAIL or CQ_HEAD to a DISABLED context is refused and sets the
  context's error interrupt bit. The context stays DISABLED.
- A write of SQ_TAIL with value ``T'`` is accepted when the context is ACTIVE,
  ``T' < 2*S`` and ``(T' - head) mod 2S`` is at least ``(T - head) mod 2S``
  and at most ``S``, where ``T`` is the old tail and ``head`` the submission
  head in the cycle of the check. Otherwise it is refused, and the context
  enters ERROR, except during ABORTING, where the write is refused and the
  state does not change.
- A write of CQ_HEAD with value ``H'`` is accepted when ``H' < 2*Sc`` and
  ``(tail - H') mod 2Sc`` is at most ``(tail - H) mod 2Sc``, where ``tail`` is
  the completion tail in the cycle of the check. Otherwise it is refused and
  the context enters ERROR, except during ABORTING, as given under Abort and
  drain.
- Both writes are checked in the cycle after the later of their AW and W
  handshakes, and they are performed one cycle after the check. The state,
  head and tail of the check cycle decide the outcome.
- A context in ERROR fetches nothing more. Jobs already accepted complete
  normally. Software leaves ERROR by clearing enable once the context is
  idle.

Debug window
~~~~~~~~~~~~

The debug window halts one core at a time before a reduction update, steps
it one update at a time and reads its reduction state. It occupies offsets
0x800 to 0x8FF. Offsets 0x810 and above are unmapped.

======  ==========  ======  =====  ===============================================
Offset  Name        Access  Reset  Fields
======  ==========  ======  =====  ===============================================
0x800   DBG_CTRL    RW      0      [0] halt, [1] step (W1S), [5:4] core
0x804   DBG_STATUS  RO      0      [0] halted, [1] permitted, [2] data ready,
                                   [7:4] sequencer state
0x808   DBG_SELECT  RW      0      [3:0] register, [15:8] word index
0x80C   DBG_DATA    RO      0      Bits ``32*k + 31`` to ``32*k`` of the selected
                                   register, where ``k`` is the word index
======  ==========  ======  =====  ===============================================

Permission
^^^^^^^^^^

Debug is permitted for core ``c`` when the synchronized strap is set,
CTRL.lock is clear, the clearing sweep is done, and core ``c`` has no secret
job. A core has a secret job from the cycle a secret job is staged for it
until the core and its staging slot have finished zeroizing after that job.
STATUS.debug (0x00C bit 1) shows the first three terms only.

- Every access to DBG_STATUS, DBG_SELECT and DBG_DATA, and every DBG_CTRL
  read, is checked against the core selected in DBG_CTRL. It answers SLVERR
  and has no effect when debug is not permitted for that core. A DBG_STATUS
  read that is answered therefore shows bit 1 set.
- A DBG_CTRL write is checked against the core it names in bits 5:4, so
  software can move away from a core that holds a secret job. It answers
  SLVERR and changes nothing when that core is at or above NUM_CORES or debug
  is not permitted for it.
- When debug stops being permitted for a core, its halt bit and any step
  waiting for it are cleared in the next cycle, and the core resumes.

Halt and step
^^^^^^^^^^^^^

DBG_CTRL stores one halt bit per core. A write selects the core in bits 5:4
and sets that core's halt bit to bit 0. The other cores keep theirs. A read
returns the selected core, its halt bit and, in bit 1, whether a step is
still waiting for it.

A core whose halt bit is set stops before its next reduction update.

- In the ITER state it holds at once. An update that is already in flight
  completes, so the state shown is always the state after a whole number of
  updates.
- Earlier in a job (IDLE, DISPATCH, LOAD, INIT) it runs on and stops before
  the first update. Stages that follow ITER run unchanged.
- DBG_STATUS.halted reads 1 only while the core is in ITER, holds because of
  its halt bit, has no update in flight and has no step waiting.
- The halt ends when the run ends, that is when the zero flag is seen in
  fast mode or after ``N_ct(w)`` update cycles in constant-time mode. The
  core then finishes the job as usual. In fast mode the two lag updates that
  follow the zero state are applied without a step, so a fast job cannot be
  stepped past the update that makes ``a`` or ``b`` zero.
- Clearing the halt bit resumes the core. A job that was halted ends with
  the same result fields, status and iteration count as the same job run
  without a halt.

Writing DBG_CTRL with bits 1 and 0 both set asks for one step of the named
core. The core applies exactly one update cycle and holds again. The
iteration count (register 7) rises by exactly one, and the values read
afterwards equal the reference model's state after that update. A step
written while the core is still before ITER is applied as the first update.
A step written with bit 0 clear, or while another step is still waiting, has
no further effect. In constant-time mode an update cycle after the lag
updates is a hold, so a step there raises the count and leaves the values
unchanged, as in the model's trace.

Abort wins over halt. A halted core whose job's context is aborted ends that
job as ABORTED within the 8 cycles given under Abort and drain. Its halt bit
stays set, so its next job halts again.

A halted constant-time job takes more cycles than the same job unhalted.
Its record is the normal record, with no flag. The constant-time guarantee
holds only for jobs that are not halted.

Halt and secret jobs
^^^^^^^^^^^^^^^^^^^^

A secret job is never staged on a core whose halt bit is set in the cycle of
staging. No job of any kind is assigned to a core whose halt bit is set, so
jobs go to the other cores or wait until the bit is cleared. A halt bit set
by a DBG_CTRL write that was answered OKAY stays set until a later DBG_CTRL
write clears it or debug stops being permitted through the strap, the lock
or reset. A secret job never clears it.

We get this from the timing of DBG_CTRL writes. A DBG_CTRL write is
performed in the second cycle after its AW and W have both been accepted.
In that cycle a write that sets a halt bit already keeps slx_ring from
assigning any job to the core it names, and the write is refused with SLVERR
if that core has a secret job or has been assigned one that is not yet
staged. A job that is not secret and was assigned in the cycle before is
still staged on that core, and it runs when the halt is released.

Sequencer state
^^^^^^^^^^^^^^^

DBG_STATUS[7:4] shows the state of the selected core.

====  ========  ===========================================================
Code  State     Meaning
====  ========  ===========================================================
0     SWEEP     Clearing after reset
1     IDLE      No job
2     DISPATCH  Job taken from the staging slot
3     LOAD      Operands loaded and 3*a0, 3*b0 formed
4     INIT      Reduction state set up
5     ITER      Reduction updates, or held by the halt bit
6     POST      Zero flag checked after the run
7     SLOT      Waiting for a free result slot
8     PASS      Result passes through the CPA
9     FINISH    Checker verdict
10    FAIL      Checker mismatch or watchdog, rerun or FAULT follows
11    ABORT     Job ended by an abort
12    RESULT    Result handed to the completion unit
15    OTHER     Any other state
====  ========  ===========================================================

State readout
^^^^^^^^^^^^^

DBG_SELECT names a register of the reduction state and a 32-bit word of it.
The values are those of the core's own operands after the common power of
two is stripped and the swap is applied, as the reduction algorithm note
defines ``a``, ``b``, ``u``, ``y``, ``m`` and ``n``.

====  ===============  ======================================================
Code  Register         Value
====  ===============  ======================================================
0     a                Value of the carry-save pair, two's complement
1     b                As a
2     u                As a
3     y                As a
4     m                As a
5     n                As a
6     delta            Sign-extended to 32 bits
7     iteration count  Update cycles applied so far in this run
8     job              [3:0] context, [7:4] opcode, [8] ct
9-15  reserved         Reads 0
====  ===============  ======================================================

- The value of a pair is the sum of its two vectors, each taken as a signed
  number. Word ``k`` holds bits ``32*k + 31`` to ``32*k`` of that value, and
  words above the pair read as its sign extension, up to word 255.
- For registers 6 to 8, word 0 holds the field and higher words read as its
  extension (the sign for delta, zero for the others).
- The iteration count starts at 0 with each run, a rerun included, and
  equals the number of entries of the model's per-update trace applied so
  far. In fast mode it equals ``T`` only after the run.

A write of DBG_SELECT, a step and the start of a halt each start a new
conversion, and DBG_STATUS[2] reads 0 until it is done. The word is ready at
most 256 cycles after the DBG_SELECT write or after DBG_STATUS.halted rises.
DBG_SELECT is one register shared by all cores, and every halted core
converts the selected word for itself.

A DBG_DATA read is answered when DBG_STATUS.halted and DBG_STATUS[2] are both
1. While the word is not ready the read waits. If DBG_STATUS.halted is 0 when
the read arrives, or falls while it waits, the read answers SLVERR with zero
data. A readout does not change the reduction state, the zero detect or any
counter, and reading does not count as an update.

Refused accesses
^^^^^^^^^^^^^^^^

Each of these answers SLVERR and has no effect. A refused read returns zero.

- Any debug access while debug is not permitted for the core it is checked
  against, as given under Permission. This includes the whole clearing sweep
  after reset and the cycles before it.
- A DBG_CTRL write naming a core at or above NUM_CORES.
- A write of DBG_STATUS or DBG_DATA.
- A DBG_DATA read while DBG_STATUS.halted is 0, as given above.
- An access to 0x810 to 0x8FF.

Descriptor
----------

A descriptor is 64 bytes, little-endian, at ``SQ_BASE + 64*(index mod S)``.

======  =====  ===========  ====================================================
Bytes   Bits   Field        Meaning
======  =====  ===========  ====================================================
0..3    3:0    opcode       1 XGCD, 2 INV
0..3    4      ct           1 constant-time mode, 0 fast mode
0..3    5      secret       Operands from and results to the key port
0..3    6      irq          Raise the completion interrupt for this job at once
0..3    15:7   reserved     Must be zero
0..3    27:16  width        Declared width w in bits, 64 to W
0..3    31:28  reserved     Must be zero
4..7           key_handle   Key manager handle, secret jobs only
8..15          tag          Returned in the record
16..23         a_addr       Address of A (the operand to invert for INV)
24..27         a_len        Bytes available at a_addr
28..31         b_len        Bytes available at b_addr
32..39         b_addr       Address of B (the modulus for INV)
40..47         res_addr     Address of the result area
48..51         res_len      Bytes available at res_addr
52..63         reserved     Must be zero
======  =====  ===========  ====================================================

Operands are unsigned, little-endian, ``slx_operand_bytes(w) =
16*ceil(w/128)`` bytes each, and every bit at position ``w`` or above must be
zero. For a secret job the address and length fields of the operands and the
result are ignored.

Result layout
-------------

A result field is ``F = 16*ceil((w + 2)/128)`` bytes of little-endian two's
complement, sign-extended to its full length. XGCD writes ``g`` at offset 0,
``b_a`` at ``F`` and ``b_b`` at ``2F``, with ``b_a*A + b_b*B = g``. INV writes
one field at offset 0: the inverse in ``[0, B)``, or ``g`` when the status is
NOT_INVERTIBLE.

====  ======  ======
w     F       XGCD
====  ======  ======
64    16      48
256   48      144
512   80      240
1024  144     432
2048  272     816
====  ======  ======

Completion record
-----------------

A record is 16 bytes at ``CQ_BASE + 16*(slot mod Sc)``, written as one beat.

======  =====  ==========  ====================================================
Bytes   Bits   Field       Meaning
======  =====  ==========  ====================================================
0..7           tag         From the descriptor. A descriptor whose read failed
                           gives tag 0 and the secret flag clear, also when it
                           ends ABORTED, and its irq flag is not used
8..9           index       Submission ring index of the descriptor
10             status      Status code
11      0      rerun       The job was rerun after a checker mismatch
11      1      secret      The job was secret
11      7      phase       Bit log2(Sc) of the completion slot index
12..15         iterations  Iteration count T, zero for secret jobs and for jobs
                           that did not run
======  =====  ==========  ====================================================

Records of one context are written in the order of their descriptors. Result
data of different jobs may be written in any order. Every write response of a
job's result data is received before its record is written, and the record's
response is received before CQ_TAIL moves past it. Every read of a job's
operands has been answered before its record is written, also when the job
ends as READ_ERROR or ABORTED.

Status codes
------------

======  ==============  ===================================================
Code    Name            Meaning
======  ==============  ===================================================
0x00    DONE            Result written
0x01    NOT_INVERTIBLE  INV with ``g != 1``, the field holds ``g``
0x02    ZERO_OPERAND    A or B is zero
0x03    RANGE_ERROR     A bit at position ``w`` or above is set
0x10    BAD_OPCODE      Unknown opcode
0x11    BAD_WIDTH       Width below 64 or above W
0x12    BAD_BUFFER      Misaligned address, zero length or short buffer
0x13    RESERVED_SET    A reserved field is not zero
0x20    DESC_ERROR      SLVERR or DECERR on the descriptor read
0x21    READ_ERROR      SLVERR or DECERR on an operand read
0x22    WRITE_ERROR     SLVERR or DECERR on a result write
0x30    ABORTED         The context was aborted before the job finished
0x31    FAULT           The checker failed twice, or an upset was caught
0x32    KEY_ERROR       Key port error, framing error or timeout
======  ==============  ===================================================

Descriptor checks are made in the order RESERVED_SET, BAD_OPCODE,
BAD_WIDTH, BAD_BUFFER, and the first that fails is reported. BAD_BUFFER
covers any of ``a_addr``, ``b_addr`` or ``res_addr`` not 16-byte aligned, a
length of zero, ``a_len`` or ``b_len`` below ``16*ceil(w/128)`` and
``res_len`` below the result size. These jobs make no operand or result
access. Operand checks follow the reduction algorithm note: RANGE_ERROR wins
over ZERO_OPERAND.

Outcome of each bad input
~~~~~~~~~~~~~~~~~~~~~~~~~

===============================  ==================  ======================================
Input                            Status              Memory effect
===============================  ==================  ======================================
Zero operand, fast               ZERO_OPERAND        Operands read, no result written
Zero operand, constant-time      ZERO_OPERAND        Result area written with zeros
Bits above w                     RANGE_ERROR         As zero operand
Both operands even               DONE                Power of two stripped and restored
INV, g not 1                     NOT_INVERTIBLE      Field holds g
Width above W or below 64        BAD_WIDTH           Descriptor read only
Unknown opcode                   BAD_OPCODE          Descriptor read only
Misaligned, zero, short buffer   BAD_BUFFER          Descriptor read only
Descriptor read error            DESC_ERROR          Record only, index from the ring
Operand read error, any beat     READ_ERROR          Rest of the read drained before the
                                                     record, no result
Result write error               WRITE_ERROR         Result area contents undefined
Record write error               none                Context enters ERROR, error interrupt,
                                                     CQ_TAIL still moves past the slot
Bad doorbell or CQ head          none                SLVERR, context enters ERROR
Abort                            ABORTED             See below
Checker mismatch twice           FAULT               No result written
Job token upset at handoff       FAULT               No result written, see below
Key stream error or timeout      KEY_ERROR           No result written
Result packet past its deadline  KEY_ERROR           Result slot cleared, packet cut
===============================  ==================  ======================================

A secret job's record never carries a status derived from its operand
values, and its iteration count is zero. ZERO_OPERAND, RANGE_ERROR and
NOT_INVERTIBLE of a secret job appear only on ``key_out_status_o``, and its
record then reads DONE. Descriptor-level statuses, KEY_ERROR, ABORTED and
FAULT appear in the record as for any job.

A job whose token fails its parity check where the completion unit takes
the result from the core ends as FAULT, whatever status the core gave it,
ABORTED included. Its record goes to the job's own completion slot, in order
with the other records of its context, and carries:

- status FAULT, an iteration count of zero and the rerun flag of the core;
- the secret flag and the interrupt request of the descriptor;
- the tag and index as the completion unit took them. An upset in those
  fields leaves one bit of them different from the descriptor, so software
  should identify the record by its slot.

No result is written. A secret job with a key ID sends a status-only packet
of one word with status FAULT, also in constant-time mode, because the
packet length is taken from the token that failed the check.

Fetch and dispatch
------------------

A context is eligible for a fetch when it is ACTIVE, enabled and not
draining, has a posted descriptor that has not been fetched, has a free
completion slot (fewer reserved slots not yet released through CQ_HEAD than
the completion ring holds) and has fewer than CreditJobs jobs accepted
without a record. A fetch reserves the completion slot of its descriptor. At
most four descriptors are fetched and not yet dispatched or sent to the
record path. A descriptor read can reach AR after the fetch is decided. Up
to four descriptor reads decided before an abort, a drain or the entry into
ERROR can appear on AR after it, and each of these descriptors gets its
record.

Fetches are shared by weighted round-robin. The context of the last fetch
keeps the turn for up to ``w_c`` fetches in a row while it stays eligible,
where ``w_c`` is CTX_CTRL.weight and 0 counts as 1. The turn then passes to
the next eligible context in increasing number, wrapping at NUM_CTX.

- While every context stays eligible at every fetch, the fetches repeat in
  rounds of ``sum(w)`` with ``w_c`` fetches of context ``c`` in a row. Over
  any ``N`` consecutive descriptor fetches, context ``c`` then has ``n_c`` of
  them with ``|n_c - N*w_c/sum(w)| < w_c``.
- A context that is not eligible when its turn comes loses the rest of its
  run. The rule above therefore holds only over stretches in which no
  context runs out of posted descriptors, completion slots or credits.
- A descriptor fetch is one 64-byte read inside a context's submission ring,
  so a test counts fetches per context on AR.

A fetched descriptor that fails a check, or whose context is aborting, goes
to the record path without waiting for a core or for descriptors of other
contexts fetched before it. It waits only for older descriptors of its own
context, and the descriptors of an aborting context leave one after another.
Every other descriptor is dispatched to the staging slot of a core. In each
cycle the oldest such descriptor whose context has no older descriptor
waiting is dispatched, to any core that has a free staging slot and whose
halt bit is clear. A core with its halt bit set takes no new
job, open or secret. Descriptors of one context leave in fetch order, and
the records follow submission order as stated under Completion record.

When no descriptor fails a check, no context aborts and no halt bit is set,
jobs are dispatched in fetch order, so the share rule holds for dispatches as
well.

Abort and drain
---------------

Writing CTX_CTRL.abort moves an ACTIVE or ERROR context to ABORTING. In any
other state the abort bit has no effect, also in a write that enables the
context.

- No further descriptor is fetched. Every descriptor already fetched still
  gets exactly one record, in order. A job that has not yet taken a result
  slot ends as ABORTED, also when its reduction has ended and it waits for a
  slot. A job whose result is being written completes with its real status.
- A fetched descriptor of the context goes to the record path at once as
  ABORTED. A job that is staged and not yet taken by its core ends as
  ABORTED once every operand read it has issued is answered, whatever the
  core is running, and its slot is cleared if the job is secret and is then
  freed. A job in a core is stopped within 8
  cycles, and a secret one then spends ``Z_core`` cycles on zeroization
  before its result is handed over. A core halted by debug stops a job of
  the context in the same way.
- When the context is idle again, SQ_HEAD is set to SQ_TAIL and the context
  returns to ACTIVE. The descriptors skipped this way get no record and
  are never read again. CTX_CTRL.abort reads 1 until then, and doorbells
  written meanwhile are refused without a state change.
- A refused CQ_HEAD write and a record write answered SLVERR or DECERR do
  not stop an abort. They set the error bit, the context stays ABORTING,
  and the abort ends in ACTIVE as above. An error in the cycle in which the
  abort takes effect is treated the same way. Software that needs the
  context stopped after such an error clears enable once it is idle.
- An abort never cuts a result packet of the context that has started on
  the key result stream, and it waits for no packet of the context, as
  given under Errors, timeout and abort. Only a packet cut at its deadline
  holds its record for the discard and the slot clearing, as given under
  Result timeout.

Abort bound
~~~~~~~~~~~

The bound assumes a memory that answers every burst within ``L`` cycles.
The last R beat of a read burst arrives at most ``L`` cycles after the cycle
in which its ARVALID rose. The B response of a write burst arrives at most
``L`` cycles after the later of the cycle in which its AWVALID rose and the
cycle in which its first W beat was presented. Cycles with AR, AW or W ready
low count inside ``L``. A test takes ``L`` as the largest such latency seen
in the run.

The context leaves ABORTING at most ``C + k*L`` cycles after the cycle in
which the abort write is accepted (the later of its AW and W handshakes).
A register read accepted after that returns state ACTIVE and abort 0.

=====  ===================================================  ==================================
Term   Value                                                Meaning
=====  ===================================================  ==================================
Bf     ``ceil((W + 2)/128)``                                Beats of a result field at width W
BR     ``ceil(3*Bf/16) + 1``                                Bursts of the largest result
                                                            write, one more for a 4 KiB
                                                            crossing
k      ``16 + 8*NC + 16*BR + (2*NC + 4 + J*NX)*(BR + 1)``   Bursts that can be answered before
                                                            the last record of the context
C      ``200 + Z_core + 3*NC*(NC + 1)*(9*Bf + 2) + 16*k``   Cycles inside the engine
=====  ===================================================  ==================================

``NC`` is NUM_CORES, ``NX`` is NUM_CTX and ``J`` is CreditJobs. The terms
are counted as follows.

- Reads. The last descriptor read of the context can wait behind 8 bursts in
  flight, 4 bursts of queued requests, and for each of the four fetch slots
  one descriptor burst and one operand request of up to 2 bursts from every
  stage, which gives ``16 + 8*NC``.
- Writes. Its records can wait behind 8 write requests in flight, once
  while one of its jobs waits for a result slot and once after, each of up
  to ``BR`` bursts. They can also wait behind the results in the result
  slots of its cores (``2*NC``), 4 queued records and, for each of its ``J``
  records, one record of every other context. Each of these records can
  follow one result write, hence the factor ``BR + 1``.
- Reorder storage. A stored record whose sequence number is the next of its
  context is read within ``NX`` cycles in which the post FIFO of 4 records
  has a place left after the read of the cycle before. A record that
  arrives in order passes the storage only while no stored record is ready,
  so it never takes that place. At most 4 queued records and one record of
  every other context are therefore posted ahead of a stored record.
- Inside the engine. ``Z_core`` of a secret job, a result packet of at most
  ``3*FW`` words and the clearing of its result slot for each of up to
  ``3*NC`` secret jobs of the context, each behind up to ``NC`` packets of
  other contexts that are not stalled, 16 cycles per burst for the engine's
  own steps between bursts, and 200 cycles for the register write, the core
  stop and the pipelines of the ring, the stages and the completion unit.

Nothing else of another context enters the bound, and no behaviour of the
key manager enters it. A job of another context that waits for a core, a core
halted by debug and a result packet stalled on the key result stream, of
the context or of another, do not delay the abort. The bound at the builds
of the top-level test list, with ``Z_core`` included, is:

====  ==  ==  ==  ===  =====
W     NC  NX  J   k    C
====  ==  ==  ==  ===  =====
64    1   1   4   86   1652
64    1   8   4   170  2996
64    2   8   8   280  4888
64    4   1   16  164  3494
256   1   8   4   170  3112
256   2   8   8   280  5220
512   3   16  12  678  12758
1024  2   8   8   368  7616
2048  1   16  4   524  9580
====  ==  ==  ==  ===  =====

Drain stops fetching while it is set. The context completes what it has
accepted and then reads idle.

Ordering rules
--------------

Where requests meet on one address or resource the outcome is:

- Doorbell write during a fetch of the same context: the new tail is checked
  against the head of that cycle. A fetch never reads past the tail of the
  cycle it is issued in, and a later doorbell makes later descriptors
  eligible.
- Abort during a completion: a record already in the reorder storage or
  being written is posted with its real status. Everything else of the
  context completes as ABORTED.
- Configuration write against the lock: the lock is checked in the cycle the
  write is performed. A write that arrives with or after the lock-setting
  write's response is refused.
- Two cores finishing jobs of one context: the records are posted in
  submission order whatever order the cores finish in. Result data may be
  written in either order.
- Completion-head write racing a record write: the head is checked against
  the tail of that cycle. A record whose response has not been received has
  not moved the tail, so the slot it occupies cannot be released by
  software.
- Two contexts whose jobs are staged on one core: the core takes them in the
  order they were staged.
- Read and write accesses of the register port are served in the order
  stated above. The order between an AXI4-Lite read and a write that has not
  been answered is free.
- A DBG_CTRL write setting a halt bit against a secret job for the same
  core: one of the two wins, as given under Halt and secret jobs.
- An IRQ_STATUS write clearing a bit against an event setting it: the event
  wins, as given under Interrupts.
- A key request ID issued again against a word of the ended request with
  that ID: the word is dropped, as given under Errors, timeout and abort.
- A record of an aborting context against a result packet stalled on
  ``key_out``, of its own context or of another: the record is posted
  without waiting, as given under Errors, timeout and abort, unless its
  own packet has been cut, as given under Result timeout.
- A job of any context against secret results that fill both result slots
  of its core while ``key_out`` is stalled: the job waits, as given under
  Result slots.

Interrupts
----------

``irq_o`` is high while any bit of ``IRQ_STATUS & IRQ_MASK`` is set. The
completion bit of a context is set when its count of unreported records
reaches COAL_COUNT, when COAL_TIMEOUT cycles pass after the first of them,
or at once for a record of a descriptor with the irq flag. Setting the bit
resets the count and the timer. The error bit is set when the context enters
ERROR, and during ABORTING on an error that would otherwise enter it.

A record counts in the cycle of the B handshake of its write on the memory
port, if the response is OKAY. A record whose write gets SLVERR or DECERR
does not count and sets the error bit instead. A record counts whether or not
its completion bit is already set, and the mask has no effect on the count or
the timer. Enabling a context discards its count and its timer.

Interrupt timing
~~~~~~~~~~~~~~~~

The path from an event to ``irq_o`` has no arbitration, so every delay below
is exact. Cycle ``t`` is the cycle of the event's handshake, that is, the
cycle at whose closing clock edge valid and ready are both high. For a
register write it is the cycle of the later of its AW and W handshakes.
``irq_o`` takes its new value in the cycle given, and IRQ_STATUS holds a bit
that an event sets from that cycle on.

=========================================  ==========================================  ==============
Event                                      Cycle ``t``                                 ``irq_o`` in
=========================================  ==========================================  ==============
Record that reaches COAL_COUNT             B handshake of the record write             ``t + 3``
Record of a descriptor with the irq flag   B handshake of the record write             ``t + 3``
Coalescing timeout                         B handshake of the first unreported record  ``t + C + 3``
Record write answered SLVERR or DECERR     B handshake of the record write             ``t + 3``
Refused SQ_TAIL or CQ_HEAD write that      AW and W both accepted                      ``t + 4``
sets the error bit
IRQ_STATUS write                           AW and W both accepted                      ``t + 2``
IRQ_MASK write                             AW and W both accepted                      ``t + 2``
=========================================  ==========================================  ==============

``C`` is COAL_TIMEOUT. A write of IRQ_STATUS or IRQ_MASK changes ``irq_o`` in
the cycle in which ``s_axil_bvalid_o`` rises. A bit that is already set, or
masked, leaves ``irq_o`` as it is.

- The timer of a context starts at the B handshake of its first record after
  the last completion event or after the context was enabled. Its event
  reports every record whose B handshake is in cycle ``t + C`` or earlier. A
  record in cycle ``t + C + 1`` starts a new count and a new timer.
- A COAL_COUNT write accepted in cycle ``w`` is compared at the next record,
  which raises the event if the count has already reached the new value. A
  record whose B handshake is in cycle ``w`` or earlier is compared with the
  old value, and one in cycle ``w + 1`` or later with the new value.
- A COAL_TIMEOUT write of a nonzero value accepted in cycle ``w`` applies to
  a timer that is already running. Its event then changes ``irq_o`` in the later of cycles
  ``t + C + 3`` (with the new ``C``) and ``w + 4``. The timer keeps counting
  while COAL_TIMEOUT is 0, modulo 2^16, so after ``k`` wraps ``t`` stands for
  ``t + k*2^16``, the start of the lap in which the write is accepted. A
  write of 0 stops the timeout event, and the count alone raises the event
  until a nonzero value is written.
- A COAL_TIMEOUT write accepted in cycle ``t + C`` (with the old ``C``) or
  later comes too late for the running timer. Its event reports the records
  with the old value and changes ``irq_o`` in cycle ``t + C + 3``, and the
  written value applies from the next timer.

An IRQ_STATUS write clears its bits in cycle ``t + 2`` of the table, the
cycle after it is performed. An event that sets a bit in that cycle or later
leaves the bit set, so no event is lost. An event that set the bit in cycle
``t + 1`` or earlier is cleared by the write if the write has the bit at 1.
For a record response in cycle ``b`` and a clear accepted in cycle ``t``, the
bit therefore reads 1 after the clear exactly when ``b >= t - 1``.

Core zeroization
----------------

After every secret job the core clears everything that held the job's
operands, intermediate values or results, and only then hands the result
over. The clearing covers ``a``, ``b``, ``u``, ``y``, ``m`` and ``n`` (both
carry-save vectors), ``a0``, ``b0``, ``3*a0``, ``3*b0``, delta, the
stage facts of the job (common power, swap, bit lengths, operand status),
the signs, counts and flags derived from the data, the CPA lanes and word
buffer, and the checker's residues. It is done however the job ends (DONE,
an operand-value status, KEY_ERROR, ABORTED or FAULT), also after a rerun
and for a secret job that ends before it runs. Non-secret jobs are not
zeroized.

The core's zeroization takes exactly ``Z_core`` cycles, where the word
buffer holds ``2**ceil(log2(FW + 4))`` words and ``FW =
2*ceil((W + 2)/128)``:

.. code-block:: text

   Z_core = 2**ceil(log2(FW + 4)) + 2

====  ======
W     Z_core
====  ======
64    10
256   18
512   18
1024  34
2048  66
====  ======

From the core's take of the job to the handoff of its result, a
constant-time secret job takes ``Z_core`` cycles more than the same job
without the secret flag. Zeroization belongs to secret jobs only. It is not
part of the 160 cycles of pre- and post-processing allowed per job. A fast
job at W = 1,024 spends at most 160 cycles between its last operand beat on
R and the first AW of its result, beyond its ``T + 2`` update cycles. After
a reset, the sweep leaves the core in the same cleared state.

Constant-time mode
------------------

A constant-time job of a given opcode and width takes the same number of
cycles from its dispatch to its record and makes the same AXI accesses in the
same order, with the same addresses, lengths and response-to-request
spacing, whatever its operand values. This holds for jobs that see no bus
error, no abort, no rerun, no fault, no key error and no result timeout. The
result timeout acts only on the packet that reaches its deadline, so it
changes no cycle count of a job whose own packet is sent in time. Contention with other jobs for the
memory port changes timing, so the guarantee is stated for an engine that
runs only that job against a memory of fixed latency.
