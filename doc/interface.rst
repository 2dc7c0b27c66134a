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

- One request is sent per secret job. It asks for ``2*ceil(w/64)`` words,
  first ``a0`` from word 0 upward, then ``b0``. The key manager answers with
  exactly that many words carrying the request's ID, with ``last`` on the
  final one. Words of different requests may interleave.
- A request ends with KEY_ERROR when a word has ``error`` set, when ``last``
  comes early or is missing on the final word, or when the request is open
  longer than ``KEY_TIMEOUT`` cycles. Words that arrive later with that ID
  are accepted and dropped. A word whose ID is not open is accepted and
  dropped. Only the job that owns the ID is affected.
- Abort ends an open request the same way as a timeout, with status ABORTED.
- Every accepted request gets exactly one result packet with its ID. A job
  that ends DONE returns its result fields as 64-bit words in the memory
  layout below. A constant-time job always returns the full length, with
  zero data when the job failed. A fast job that fails returns one word of
  zero data. ``key_out_status_o`` carries the status.
- An ID is reused only after its result packet has been sent.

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
writes are refused, W1C clears the bits written as 1, W1S sets them.

Global registers
~~~~~~~~~~~~~~~~

======  ============  ======  ===========  ========================================
Offset  Name          Access  Reset        Fields
======  ============  ======  ===========  ========================================
0x000   ID            RO      0x534C5847
0x004   CONFIG        RO      build        [11:0] W, [14:12] NUM_CORES-1, [19:15]
                                           NUM_CTX, [26:20] CreditJobs
0x008   CTRL          W1S     0            [0] lock. Set by writing 1, cleared only
                                           by reset
0x00C   STATUS        RO      0            [0] ready (sweep done), [1] debug
                                           permitted, [2] strap, [3] lock
0x010   IRQ_STATUS    W1C     0            [15:0] completion per context, [31:16]
                                           error per context
0x014   IRQ_MASK      RW      0            Same layout, 1 enables
0x018   COAL_COUNT    RW      1            [7:0] completions per interrupt event,
                                           0 counts as 1
0x01C   COAL_TIMEOUT  RW      0            [15:0] cycles from the first unreported
                                           completion, 0 disables the timer
0x020   KEY_TIMEOUT   RW      0x00100000   Cycles a key request may stay open
0x030   JOBS_DONE     RO      0            Records posted
0x034   JOBS_ERROR    RO      0            Records posted with a status other
                                           than DONE
0x038   FAULTS        RO      0            Records with status FAULT
0x03C   RERUNS        RO      0            Records with the rerun flag
0x040   CYCLES        RO      0            Free-running cycle counter
0x044   BUSY0..3      RO      0            Busy cycles of core 0..3 (0x044+4*c)
======  ============  ======  ===========  ========================================

Counters wrap at 2^32. Writes to them are refused.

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
0x28    CTX_STATUS  RO      0      [1:0] state, [2] idle, [31:16] jobs accepted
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
- With CTRL.lock set, any write of CTX_CTRL enable or weight to a context
  that is not DISABLED is refused, and every debug window access is refused.
  Doorbells, completion heads, abort and drain still work. A CTX_CTRL write
  that sets only abort or drain is not refused.

Doorbell and completion head rules:

- A write of SQ_TAIL or CQ_HEAD to a DISABLED context is refused and sets the
  context's error interrupt bit. The context stays DISABLED.
- A write of SQ_TAIL with value ``T'`` is accepted when the context is ACTIVE,
  ``T' < 2*S`` and ``(T' - head) mod 2S`` is at least ``(T - head) mod 2S``
  and at most ``S``, where ``T`` is the old tail and ``head`` the submission
  head in the cycle of the write. Otherwise it is refused, and the context
  enters ERROR, except during ABORTING, where the write is refused and the
  state does not change.
- A write of CQ_HEAD with value ``H'`` is accepted when ``H' < 2*Sc`` and
  ``(tail - H') mod 2Sc`` is at most ``(tail - H) mod 2Sc``, where ``tail`` is
  the completion tail in the cycle of the write. Otherwise it is refused and
  the context enters ERROR.
- A context in ERROR fetches nothing more. Jobs already accepted complete
  normally. Software leaves ERROR by clearing enable once the context is
  idle.

Debug window
~~~~~~~~~~~~

Offsets 0x800 to 0x8FF. Debug is permitted when the strap is set, the lock
is clear, the sweep is done and the selected core holds no secret job. Every
access while debug is not permitted answers SLVERR.

======  ==========  ======  ================================================
Offset  Name        Access  Fields
======  ==========  ======  ================================================
0x800   DBG_CTRL    RW      [0] halt, [1] step (W1S), [5:4] core
0x804   DBG_STATUS  RO      [0] halted, [1] permitted, [7:4] core state
0x808   DBG_SELECT  RW      [3:0] register, [15:8] word
0x80C   DBG_DATA    RO      32 bits of the selected word
======  ==========  ======  ================================================

Descriptor
----------

A descriptor is 64 bytes, little-endian, at ``SQ_BASE + 64*(index mod S)``.

=====  =====  ===========  ==================================================
Bytes  Bits   Field        Meaning
=====  =====  ===========  ==================================================
0..3   3:0    opcode       1 XGCD, 2 INV
0..3   4      ct           1 constant-time mode, 0 fast mode
0..3   5      secret       Operands from and results to the key port
0..3   6      irq          Raise the completion interrupt for this job at once
0..3   15:7   reserved     Must be zero
0..3   27:16  width        Declared width w in bits, 64 to W
0..3   31:28  reserved     Must be zero
4..7          key_handle   Key manager handle, secret jobs only
8..15         tag          Returned in the record
16..23        a_addr       Address of A (the operand to invert for INV)
24..27        a_len        Bytes available at a_addr
28..31        b_len        Bytes available at b_addr
32..39        b_addr       Address of B (the modulus for INV)
40..47        res_addr     Address of the result area
48..51        res_len      Bytes available at res_addr
52..63        reserved     Must be zero
=====  =====  ===========  ==================================================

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

=====  =====  ==========  ====================================================
Bytes  Bits   Field       Meaning
=====  =====  ==========  ====================================================
0..7          tag         From the descriptor, zero for DESC_ERROR
8..9          index       Submission ring index of the descriptor
10            status      Status code
11     0      rerun       The job was rerun after a checker mismatch
11     1      secret      The job was secret
11     7      phase       Bit log2(Sc) of the completion slot index
12..15        iterations  Iteration count T, zero for secret jobs and for jobs
                          that did not run
=====  =====  ==========  ====================================================

Records of one context are written in the order of their descriptors. Result
data of different jobs may be written in any order. Every write response of a
job's result data is received before its record is written, and the record's
response is received before CQ_TAIL moves past it.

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
0x31    FAULT           The checker failed twice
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

=============================  ==================  ======================================
Input                          Status              Memory effect
=============================  ==================  ======================================
Zero operand, fast             ZERO_OPERAND        Operands read, no result written
Zero operand, constant-time    ZERO_OPERAND        Result area written with zeros
Bits above w                   RANGE_ERROR         As zero operand
Both operands even             DONE                Power of two stripped and restored
INV, g not 1                   NOT_INVERTIBLE      Field holds g
Width above W or below 64      BAD_WIDTH           Descriptor read only
Unknown opcode                 BAD_OPCODE          Descriptor read only
Misaligned, zero, short buffer BAD_BUFFER          Descriptor read only
Descriptor read error          DESC_ERROR          Record only, index from the ring
Operand read error, any beat   READ_ERROR          Rest of the read drained, no result
Result write error             WRITE_ERROR         Result area contents undefined
Record write error             none                Context enters ERROR, error interrupt,
                                                   CQ_TAIL still moves past the slot
Bad doorbell or CQ head        none                SLVERR, context enters ERROR
Abort                          ABORTED             See below
Checker mismatch twice         FAULT               No result written
Key stream error or timeout    KEY_ERROR           No result written
=============================  ==================  ======================================

A secret job's record never carries a status derived from its operand
values, and its iteration count is zero. ZERO_OPERAND, RANGE_ERROR and
NOT_INVERTIBLE of a secret job appear only on ``key_out_status_o``, and its
record then reads DONE. Descriptor-level statuses, KEY_ERROR, ABORTED and
FAULT appear in the record as for any job.

Abort and drain
---------------

Writing CTX_CTRL.abort moves an ACTIVE or ERROR context to ABORTING.

- No further descriptor is fetched. Every descriptor already fetched still
  gets exactly one record, in order. A job that has not finished its
  reduction ends as ABORTED, and one whose result is being written completes
  with its real status.
- When the context is idle again, SQ_HEAD is set to SQ_TAIL and the context
  returns to ACTIVE. The descriptors skipped this way get no record and
  are never read again. CTX_CTRL.abort reads 1 until then, and doorbells
  written meanwhile are refused without a state change.
- A core stops a running job within 8 cycles of the abort reaching it.
  An abort finishes within the time to drain the context's outstanding
  reads and writes plus 2,000 cycles.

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

Interrupts
----------

``irq_o`` is high while any bit of ``IRQ_STATUS & IRQ_MASK`` is set. The
completion bit of a context is set when its count of unreported records
reaches COAL_COUNT, when COAL_TIMEOUT cycles pass after the first of them,
or at once for a record of a descriptor with the irq flag. Setting the bit
resets the count and the timer. The error bit is set when the context enters
ERROR.

The timing below is proposed and is what the top-level tests check. A record
counts in the cycle its write response is received, and the timer of a
context starts in that cycle for its first unreported record. A bit is set,
and ``irq_o`` rises if the bit is enabled, 1 to 16 cycles after the event:

- the write response of the record that reaches COAL_COUNT or carries the irq
  flag;
- COAL_TIMEOUT cycles after the write response of the first unreported
  record;
- the error response of a record write, or the acceptance (AW and W both
  taken) of a register write that moves the context to ERROR;
- for ``irq_o`` alone, the acceptance of an IRQ_MASK write that enables a bit
  already set.

``irq_o`` falls within 16 cycles of the acceptance of the IRQ_STATUS or
IRQ_MASK write that leaves no enabled bit set. A record counts whether or not
its completion bit is already set, and the mask has no effect on the count or
the timer.

Constant-time mode
------------------

A constant-time job of a given opcode and width takes the same number of
cycles from its dispatch to its record and makes the same AXI accesses in the
same order, with the same addresses, lengths and response-to-request
spacing, whatever its operand values. This holds for jobs that see no bus
error, no abort, no rerun and no fault. Contention with other jobs for the
memory port changes timing, so the guarantee is stated for an engine that
runs only that job against a memory of fixed latency.
