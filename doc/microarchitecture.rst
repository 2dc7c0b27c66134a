Microarchitecture
=================

The engine is one synchronous block on ``clk_i`` with one reset, ``rst_ni``.
``slx_top`` instantiates one ``slx_regs``, one ``slx_ring``, one ``slx_dma``,
one ``slx_cpl``, one ``slx_key`` and, per core, one ``slx_stage`` and one
``slx_core``. ``slx_core`` is structural and holds ``slx_seq``, ``slx_red``,
``slx_ctl``, ``slx_dbg``, ``slx_cpa`` and ``slx_chk``. Shared types are in
``slx_pkg`` and ``slx_axi_pkg``.

The blocks in ``rtl/common`` are used by several units. Besides the FIFO, the
RAM wrappers and the synchronizers there are two round-robin pickers.
``slx_rr_pick`` returns the index of the first request after the last grant.
It picks:

- the read client in ``slx_dma_rd``,
- the core whose result slot posts a record without a write in ``slx_cpl``,
- the core whose result slot has data to write in ``slx_cpl_writer``,
- the context whose next record is stored in ``slx_cpl_reorder``,
- the core whose slot sends a key packet, and the source of the next
  status-only packet, in ``slx_cpl_key``,
- the core whose staging slot asks for a key ID in ``slx_key``.

``slx_rr_onehot`` works on one-hot vectors and serves the three picks of
``slx_ring``: the rotation step of the weighted context pick, the target core
of a dispatch and the source of the error register. The core pick sees only
the cores whose stage has a free slot and no offer waiting and whose halt
bit is clear, so ``slx_ring`` keeps a halted core out of it.

::

                                                                AXI4-Lite  irq_o
                                                                   ^        ^
                                                                   v        |
                       +--------------------+       status       +------------+
           +---------->|                    |------------------->|            |
           |           |      slx_ring      |<-------------------|  slx_regs  |
           |  +--------|                    | cfg, aborts, halts |            |
           |  |        +--------------------+                    +------------+
           |  |             |   ^     |  ^                             ^
   cancels |  | dispatch    |   |     |  | notices                     | irq events
           |  |       desc  |   |     |  |                             |
           |  |      reads  v   |     |  +-------------------+         |
           |  v           +---------+ |      error jobs      |         |
     +-----------+        |         | +---------------+      |         |
     |           | operand|         |                 v      |         |
     | slx_stage |------->| slx_dma |    writes     +-----------------------+
     |           |  reads |         |<--------------|        slx_cpl        |
     +-----------+        |  AXI4   |               +-----------------------+
        ^     |           | master  |                  ^                 |
        |     |           +---------+                  |                 |
        |     | staged job, words                      |                 |
        |     |           +----------+     results     |                 |
        |     +---------->| slx_core |-----------------+                 |
        |                 +----------+                                   |
        |  ID requests    +----------+          secret results           |
        +---------------->| slx_key  |<----------------------------------+
           key words      +----------+
                             ^    |
                             |    v
                        key_in    key_req, key_out

``slx_stage`` and ``slx_core`` are repeated per core. Read beats return from
``slx_dma`` on one bus with no ready, and ``slx_ring`` and every stage take
those of their own client. The aborting flags of ``slx_ring`` go to every
stage and core, to ``slx_cpl`` and to ``slx_key``. ``slx_regs`` also holds
the debug window of every core, counts the records, faults and reruns of
``slx_cpl``, the busy cycles of every core and the dropped key words and
abandoned packets of ``slx_key``, and sends the coalescing settings to
``slx_cpl`` and KEY_TIMEOUT to ``slx_key``.

Handshakes are valid/ready unless a port says it has no ready. A transfer
happens in a cycle where both are high. Valid never waits for ready, and
valid and payload are held until the transfer, except where a unit below
lets an abort or a deadline withdraw an offer.

Job flow
--------

1. ``slx_regs`` holds the software-owned indices (submission tail, completion
   head) and the context configuration. ``slx_ring`` holds the engine-owned
   indices (submission head, completion tail) and the context state, and the
   two exchange them as ``slx_ctx_cfg_t`` and ``slx_ctx_status_t`` vectors.
2. ``slx_ring`` picks a context by weighted round-robin among those that are
   ACTIVE, have the enable bit set and the drain bit clear, and have a posted
   descriptor not yet fetched, a free completion slot and a free credit. The
   context of the last pick keeps the turn for up to its weight in picks in a
   row, a weight of 0 counting as 1, and the turn then passes to the next
   such context above it. It reserves the slot (``cq_reserved`` advances)
   and then fetches the 64-byte descriptor as one four-beat read of client 0.
   Up to four descriptor fetches may be outstanding.
3. Each descriptor is validated. A valid job is dispatched as an
   ``slx_job_t`` to a stage with a free slot whose core is not halted. An
   invalid one is sent to ``slx_cpl`` on the error path with its status.
   Dispatch order within a context is fetch order.
4. ``slx_stage`` reads both operands (client ``1 + core``), checks them, and
   offers the staged job to its core. The core takes it, streams the stripped
   and swapped words out of the slot, runs, writes its results into a result
   slot of ``slx_cpl`` and releases the stage slot.
5. ``slx_cpl`` writes the result data, waits for every write response, and
   posts the record in sequence order for the context. After the record's
   own response it sends a notice to ``slx_ring``, which advances the
   completion tail, and raises the interrupt event.

Post-reset sweep
----------------

Datapath registers and RAMs are not reset. After reset ``slx_stage`` clears
its staging banks, ``slx_core`` clears its datapath with the clear commands
of ``slx_seq``, and ``slx_cpl`` clears its result RAM. Each then raises its
``clear_done_o``, and ``slx_top`` ANDs the three into ``sweep_done``.
``slx_ring`` fetches and dispatches nothing and ``slx_regs`` refuses debug
access until it is high. The sweep takes at most 64 cycles plus the
depth of the largest RAM.

Unit ports
----------

The lists below are the contract between units. ``NC`` is ``NUM_CORES`` and
``NX`` is ``NUM_CTX``. Every unit also has ``clk_i`` and ``rst_ni``.

slx_regs
~~~~~~~~

.. code-block:: systemverilog

   input  axil_req_t                   axil_req_i,
   output axil_rsp_t                   axil_rsp_o,
   output slx_ctx_cfg_t    [NX-1:0]    cfg_o,
   input  slx_ctx_status_t [NX-1:0]    status_i,
   output logic            [NX-1:0]    abort_o,        // pulse, accepted abort write to an ACTIVE or ERROR context
   output logic            [NX-1:0]    bad_pointer_o,  // pulse, refused full-strobe SQ_TAIL or CQ_HEAD write, check not ABORTING
   input  logic            [NX-1:0]    irq_done_i,     // pulse per completion interrupt event
   input  logic            [NX-1:0]    irq_error_i,    // pulse per record write answered with an error
   input  logic                        count_done_i,   // pulse per record posted
   input  logic                        count_error_i,  // pulse per posted record with status not DONE
   input  logic                        count_fault_i,
   input  logic                        count_rerun_i,
   input  logic            [NC-1:0]    core_busy_i,
   input  logic                        sweep_done_i,
   input  logic                        debug_en_i,     // synchronized strap
   input  logic                        key_dropped_i,  // pulse per key word dropped
   input  logic                        key_abandoned_i, // pulse per abandoned packet
   input  logic            [NC-1:0]    core_secret_i,  // secret job staged, running or zeroizing
   input  logic            [NC-1:0]    secret_offer_i, // secret job offered by slx_ring, not staged
   output slx_dbg_req_t    [NC-1:0]    dbg_req_o,
   input  slx_dbg_rsp_t    [NC-1:0]    dbg_rsp_i,
   output logic            [NC-1:0]    core_halted_o,  // halt bits and halts being written
   output logic            [7:0]       coal_count_o,
   output logic            [15:0]      coal_timeout_o,
   output logic            [31:0]      key_timeout_o,
   output logic                        lock_o,
   output logic                        irq_o

A write is held until both its AW and W have arrived and is performed in
the next cycle. The write address is decoded in the cycle that AW is taken
and held in decoded form (target, context and debug window), because the
decode of a held address, the context select that fans out over the
configuration of every context and the write checks were together too long
a path to the configuration flops at W = 1,024 with eight contexts. The
doorbell and completion-head checks run the context status of ``slx_ring``
through a subtraction and a compare, which is too long a path to also drive
the enables of the configuration flops at 575 MHz. We
therefore register the result of the check and perform these writes one
cycle later, from the registered result. DBG_CTRL writes take the same extra
cycle for the halt rule.

We check the form of the pointer value (index range and the fill or head
rule) apart from the context state, because a well-formed write that is
refused only because its context is aborting is not an error. Every other
refused pointer write with all strobes set is an error, a malformed one
also during ABORTING.
Whether the check saw ABORTING is registered with its result.

An SQ_TAIL or CQ_HEAD write with all strobes set that is refused as an error
raises a pulse inside ``slx_regs`` in the cycle after it is performed. The
pulse sets the error bit unless the context is in ERROR in that cycle.
``bad_pointer_o`` pulses in the same cycle, but not after a check that saw
ABORTING. The abort can end between the check and the pulse, and a pulse
to ``slx_ring`` would then move the context from ACTIVE to ERROR.

The busy flag of a core is a decode of the ``slx_seq`` state and arrives
late, so ``slx_regs`` registers it before the 32-bit busy counter. The
counter therefore runs one cycle behind the core.

``slx_regs`` is built from three units and a package:

- ``slx_regs_pkg`` holds the register map and its address decode, which
  the write and read paths share.
- ``slx_regs_ctx`` holds the context registers, the doorbell, completion-head
  and context-control checks with the registered pointer check, and the
  abort, bad-pointer and error pulses. It also selects the configuration and
  status of the context that a read addresses.
- ``slx_regs_dbg`` holds the debug selection registers, the halt and step
  bits of each core, the view of the selected core and the halts that
  ``slx_ring`` sees.
- The top level keeps the AXI4-Lite channels, the global registers, the
  counters and the read multiplexer.

slx_ring
~~~~~~~~

.. code-block:: systemverilog

   input  slx_ctx_cfg_t    [NX-1:0]    cfg_i,
   output slx_ctx_status_t [NX-1:0]    status_o,
   input  logic            [NX-1:0]    abort_req_i,
   input  logic            [NX-1:0]    bad_pointer_i,
   input  logic                        sweep_done_i,
   output logic            [NX-1:0]    abort_o,        // level, context is aborting
   // descriptor reads, DMA read client 0
   output logic                        rd_req_valid_o,
   output dma_rd_req_t                 rd_req_o,
   input  logic                        rd_req_ready_i,
   input  logic                        rd_beat_valid_i, // no ready
   input  dma_rd_beat_t                rd_beat_i,
   // dispatch to the stages
   output logic            [NC-1:0]    disp_valid_o,
   output slx_job_t                    disp_job_o,
   input  logic            [NC-1:0]    disp_ready_i,
   input  logic            [NC-1:0]    core_halted_i,  // halt bits, no new job
   // untaken jobs of an aborting context, from the stages
   input  logic            [NC-1:0]    cancel_valid_i,
   input  slx_job_t        [NC-1:0]    cancel_job_i,   // status ABORTED
   output logic            [NC-1:0]    cancel_ready_o,
   // invalid and aborted descriptors to slx_cpl
   output logic                        err_valid_o,
   output slx_job_t                    err_job_o,      // status set
   input  logic                        err_ready_i,
   // completion notices from slx_cpl, no ready
   input  logic                        notice_valid_i,
   input  logic            [3:0]       notice_ctx_i,
   input  logic                        record_error_valid_i,
   input  logic            [3:0]       record_error_ctx_i

A notice reports a record written without error and a record error one
whose write failed. Each of them completes exactly one slot, so both move the
completion tail. ``disp_valid_o`` has at most one bit set. ``status_o.idle`` is high when
``cq_tail == cq_reserved``. A context leaves ABORTING when it is idle, and
then its submission head jumps to the tail.

Fetched descriptors
^^^^^^^^^^^^^^^^^^^

A fetch reserves its completion slot at the pick, and at most four picks are
in flight or held (``inflight_q``). The four beats of a descriptor are
assembled and pass through one intake register, where ``slx_ring_check``
runs, into ``slx_ring_fetched``. That unit holds four entries in flops, each
a complete ``slx_job_t`` with the status of its checks, a one-hot context and
two bit masks: ``older_q`` marks the held entries that arrived before it and
``same_q`` those of them from the same context. Both masks are set from the
held entries when the entry is written and lose a bit when another entry
leaves. There is no search over storage, only AND and OR over four entries.

- An entry may leave only when ``same_q`` is clear, so each context leaves
  in fetch order and at most one entry of a context is a candidate.
- An entry whose status is not DONE, or whose context is aborting, is an
  error candidate. The abort is applied here and not at the intake, so an
  entry that starts waiting before the abort still leaves at once.
- Among the candidates of each kind the oldest is chosen, that is the one
  whose ``older_q`` has no bit of another candidate. One dispatch and one
  error pop can happen in the same cycle, always of different contexts.

The dispatch register is loaded when some core has ``disp_ready_i`` high,
no offer waiting and ``core_halted_i`` low. The core is picked round-robin
among those. A stage keeps its free slot until a dispatch fills it, so the
offer is taken in the next cycle and a busy core never holds an entry. A
halted core is treated as full for every job, open or secret.

The error register takes from the buffer and from the cancel inputs of the
stages by round-robin over ``1 + NC`` sources. A cancel carries an untaken
staged job of an aborting context, and its record reaches ``slx_cpl`` like
any other error-path job. Sequence numbers put it in order there.

An abort is therefore held up by the context's own work: its descriptor
reads in flight, the operand reads of its staged jobs, a job of it in a
core, and its records and result packets. It also waits for the shared DMA
and completion queues.

slx_dma
~~~~~~~

.. code-block:: systemverilog

   output axi_req_t                    axi_req_o,
   input  axi_rsp_t                    axi_rsp_i,
   // read clients, 0 is slx_ring and 1 + c is the stage of core c
   input  logic            [NR-1:0]    rd_req_valid_i,
   input  dma_rd_req_t     [NR-1:0]    rd_req_i,
   output logic            [NR-1:0]    rd_req_ready_o,
   output logic                        rd_beat_valid_o,  // broadcast, no ready
   output dma_rd_beat_t                rd_beat_o,
   // write client, slx_cpl
   input  logic                        wr_req_valid_i,
   input  dma_wr_req_t                 wr_req_i,
   output logic                        wr_req_ready_o,
   input  logic                        wr_data_valid_i,
   input  logic            [127:0]     wr_data_i,
   output logic                        wr_data_ready_o,
   output logic                        wr_done_valid_o,  // no ready, request order
   output dma_wr_done_t                wr_done_o

``NR = 1 + NC``. The DMA uses ID 0 on both directions, so responses come
back in issue order. It splits a request into bursts of at most 16 beats
that never cross 4 KiB, keeps at most eight bursts outstanding per
direction, and returns every beat of every read burst to its client, error
beats included. Write data beats of a request follow its acceptance, in
request order, with all strobes set. ``wr_done`` comes after the last write
response of the request.

slx_stage
~~~~~~~~~

.. code-block:: systemverilog

   // parameters W, NUM_CTX, ClientId (= 1 + core index)
   output logic                        clear_done_o,
   output logic                        secret_o,         // a slot holds a secret job
   input  logic                        disp_valid_i,
   input  slx_job_t                    disp_job_i,
   output logic                        disp_ready_o,     // sweep done and a slot free
   input  logic            [NX-1:0]    abort_i,
   // untaken jobs of an aborting context, to slx_ring
   output logic                        cancel_valid_o,   // flop
   output slx_job_t                    cancel_job_o,     // status ABORTED
   input  logic                        cancel_ready_i,
   // key requests and operand words from slx_key
   output logic                        key_req_valid_o,  // a secret slot needs an ID
   output logic                        key_req_slot_o,
   output logic            [3:0]       key_req_ctx_o,
   output logic            [31:0]      key_req_handle_o,
   output logic            [5:0]       key_req_words_o,
   input  logic                        key_grant_i,      // same cycle, no hold
   input  logic            [3:0]       key_grant_id_i,
   input  logic                        key_word_valid_i,
   output logic                        key_word_ready_o, // low while a beat for this client arrives
   input  logic                        key_word_slot_i,
   input  logic                        key_word_operand_i,
   input  logic            [5:0]       key_word_index_i,
   input  logic            [63:0]      key_word_data_i,
   input  logic                        key_word_last_i,  // final word of the operand
   input  logic            [1:0]       key_fail_i,       // per slot, ends it with KEY_ERROR
   // operand reads
   output logic                        rd_req_valid_o,
   output dma_rd_req_t                 rd_req_o,
   input  logic                        rd_req_ready_i,
   input  logic                        rd_beat_valid_i,  // filter on client
   input  dma_rd_beat_t                rd_beat_i,
   // core side
   output logic                        job_valid_o,      // oldest untaken slot is ready
   output slx_staged_t                 job_o,
   input  logic                        job_take_i,
   input  logic                        word_start_i,     // stream the taken slot
   output logic                        word_valid_o,     // no ready
   output logic            [63:0]      word_a_o,
   output logic            [63:0]      word_b_o,
   output logic                        word_last_o,
   input  logic                        release_i         // frees the taken slot

The stage has two slots, and it is built from three units:

- ``slx_stage_slots`` holds the slot states, the job tokens, the operand
  statistics, the read and key requests with the reads in flight, and the
  cancel registers.
- ``slx_stage_intake`` holds the intake register for read beats and key
  words, and the bit scan (``slx_stage_scan``) one cycle behind it.
- ``slx_stage_store`` holds the four banks of each slot, the post-reset
  sweep and the word stream with its funnel shift.

A staged job is offered once both operands have arrived. A job ended by a
read error is offered once the slot has no operand read in flight, and one
ended by a key error at once (``op_status`` says which). A read is in flight
from the cycle its request is loaded into the request register until its
last beat has passed the intake register, so a job ended by a read error is
offered in the third cycle after that beat is on ``rd_beat_i`` at the
earliest. Slots are offered in dispatch order. On ``word_start_i`` the slot
streams ``slx_operand_words(w)`` words on consecutive cycles, the first in
the third cycle after ``word_start_i``. Word ``i`` holds bits ``64*i`` to
``64*i + 63`` of ``a0`` and ``b0`` after the strip and the swap. A stream
may be restarted for a rerun.

A secret job makes no operand read. Its slot asks ``slx_key`` for an ID and
then takes key words, which enter through the same intake register as read
beats. A read beat has no ready, so it wins that register, and a key word is
held (``key_word_ready_o`` low) in every cycle in which a read beat for this
stage arrives. A key word fills one 64-bit half of a beat row, and the final
word of an operand with an odd word count also clears the upper half, which
the funnel shift reads. The request register is loaded from the next slot
state, so a slot asks from the second cycle after its dispatch and stops in
the cycle after its grant. Only ``key_req_valid_o`` sees ``abort_i`` in the
same cycle. It is masked by the abort of the registered context, so
``slx_key`` never grants an ID to an aborting context. The other request
outputs are flops.

Each slot has its own four banks. When the core releases a secret slot, the
slot clears one row of every bank per cycle for ``ceil(W/128)`` cycles,
then reads row 0 back so that no bank output register keeps a secret word,
and clears its operand status and its nonzero, range, trailing-zero,
highest-bit, bit-length, power and swap registers. The clearing takes ``ceil(W/128) + 1`` cycles from the
cycle after ``release_i``, and the slot is free in the next cycle. The other
slot fills and streams meanwhile.

The intake register and the scan results register return to zero, every
field included, in every cycle that carries no beat. The word output
registers, and the offset, shift, swap and substitution that a stream takes
from its slot, return to zero at the end of each stream.

Abort of a staged job
^^^^^^^^^^^^^^^^^^^^^

A slot that holds a job the core has not taken (loading, finishing or
ready) when ``abort_i`` of its context is high becomes dead in the next
cycle, unless the core takes it in that same cycle. The core then ends the
job itself.

- A dead slot is never offered, taken or streamed, and it loads no further
  read or key request. A read request already in the request register is
  still issued. The offer can therefore be withdrawn without
  ``job_take_i``, and only in this case. ``job_valid_o`` then falls, or
  ``job_o`` changes to the job of the other slot when that slot is ready.
- The job leaves through ``cancel_valid_o`` with its token unchanged except
  ``status = ST_ABORTED``. The token keeps ``key_valid`` and ``key_id`` when
  an ID was granted. The cancel is offered once the slot has no read in
  flight, in the cycle after the abort at the earliest, and not before the
  second cycle after the last beat of every read that the slot issued is
  on ``rd_beat_i``.
- A slot that waits for its reads does not hold back the cancel of the
  other slot, except that two dead slots of one context leave oldest first.
  The younger one is then offered in the cycle after the older one's cancel
  is accepted at the earliest. When both cancels can go in the same cycle,
  the older slot goes first.
- An offered cancel holds until ``cancel_ready_i``, and the cancel of the
  other slot waits behind it.
- A dead secret slot is cleared as after a release, starting in the cycle
  after the abort.
- The slot is free once its cancel has been accepted, its clearing is done
  and the last beat of every read it issued has arrived. Beats that arrive
  for a dead slot are dropped. Key words of its request never arrive,
  because ``slx_key`` ends the request in the cycle of the abort and drops
  its later words by ID.

The slot asserts that a dead slot is never offered, taken or streamed, that
each dead slot sends exactly one cancel before it is free, that neither an
offer nor a cancel is raised while the slot has a read in flight, and that
a key word only reaches a loading secret slot.

slx_core
~~~~~~~~

.. code-block:: systemverilog

   // parameters W, NUM_CTX
   output logic                        clear_done_o,
   output logic                        busy_o,
   output logic                        secret_o,         // secret job held or zeroizing
   input  logic            [NX-1:0]    abort_i,
   // stage side
   input  logic                        job_valid_i,
   input  slx_staged_t                 job_i,
   output logic                        job_take_o,
   output logic                        word_start_o,
   input  logic                        word_valid_i,
   input  logic            [63:0]      word_a_i,
   input  logic            [63:0]      word_b_i,
   input  logic                        word_last_i,
   output logic                        release_o,
   // result slot side
   input  logic                        res_slot_ready_i, // a slot is free to fill
   output logic                        res_wr_valid_o,   // no ready
   output logic            [RA-1:0]    res_wr_addr_o,
   output logic            [63:0]      res_wr_data_o,
   output logic                        res_done_valid_o,
   output slx_result_t                 res_done_o,
   input  logic                        res_done_ready_i,
   // debug window
   input  slx_dbg_req_t                dbg_req_i,
   output slx_dbg_rsp_t                dbg_rsp_o

The core waits for ``res_slot_ready_i`` before it writes any word of a job,
and the slot it fills is closed by the ``res_done`` transfer. The word
address is ``field * FW + word``, where ``FW = 2*ceil((W + 2)/128)`` and the
fields are 0 (g, or the inverse for INV), 1 (``b_a``) and 2 (``b_b``). Each
field is ``slx_field_bytes(w)/8`` words of two's complement, sign-extended.
``RA = clog2(3*FW)``. Every result ends with a ``res_done`` transfer, with
``write_data`` set when the words go to memory or the key port (DONE,
NOT_INVERTIBLE, and the zeroed fields of a constant-time operand error).
``slx_result_t.status`` is the job's final status. The core releases the
stage slot in the cycle of the ``res_done`` transfer.

slx_cpl
~~~~~~~

.. code-block:: systemverilog

   output logic                        clear_done_o,
   input  slx_ctx_cfg_t    [NX-1:0]    cfg_i,
   input  logic            [NX-1:0]    abort_i,        // context is aborting
   // per core result slots
   output logic            [NC-1:0]    res_slot_ready_o,
   input  logic            [NC-1:0]    res_wr_valid_i,
   input  logic            [NC-1:0][RA-1:0] res_wr_addr_i,
   input  logic            [NC-1:0][63:0]   res_wr_data_i,
   input  logic            [NC-1:0]    res_done_valid_i,
   input  slx_result_t     [NC-1:0]    res_done_i,
   output logic            [NC-1:0]    res_done_ready_o,
   // secret results to slx_key
   output logic                        key_valid_o,
   input  logic                        key_ready_i,
   output logic                        key_id_valid_o,   // the job was given an ID
   output logic            [3:0]       key_id_o,
   output logic            [63:0]      key_data_o,
   output logic                        key_last_o,
   output slx_status_e                 key_status_o,
   input  logic                        key_drop_i,       // word discarded after its deadline
   // error path from slx_ring
   input  logic                        err_valid_i,
   input  slx_job_t                    err_job_i,
   output logic                        err_ready_o,
   // DMA write client
   output logic                        wr_req_valid_o,
   output dma_wr_req_t                 wr_req_o,
   input  logic                        wr_req_ready_i,
   output logic                        wr_data_valid_o,
   output logic            [127:0]     wr_data_o,
   input  logic                        wr_data_ready_i,
   input  logic                        wr_done_valid_i,
   input  dma_wr_done_t                wr_done_i,
   // notices and events
   output logic                        notice_valid_o,
   output logic            [3:0]       notice_ctx_o,
   output logic                        record_error_valid_o,
   output logic            [3:0]       record_error_ctx_o,
   output logic            [NX-1:0]    irq_done_o,
   output logic            [NX-1:0]    irq_error_o,
   output logic                        count_done_o,
   output logic                        count_error_o,
   output logic                        count_fault_o,
   output logic                        count_rerun_o,
   input  logic            [7:0]       coal_count_i,
   input  logic            [15:0]      coal_timeout_i

``slx_cpl`` is split into four parts. ``slx_cpl_slots`` holds the result
slots, their RAM, the clearing of secret slots and the token check of each
core (``slx_cpl_token``). ``slx_cpl_key`` sends
secret results to ``slx_key`` as packets. ``slx_cpl_writer`` issues result
and record writes to the DMA and streams their data. The top level merges
finished jobs into ``slx_cpl_reorder``, counts posted records and feeds
``slx_cpl_irq``.

``slx_cpl`` holds two result slots per core. Its reorder storage holds
``2**clog2(J)`` records per context (``J = CreditJobs``), indexed by the low
bits of ``seq``, so the index stays unique when ``seq`` wraps at twice the
ring size. The record with the next expected sequence number of its context
bypasses the storage into the four-entry post FIFO, but only while no
stored record is ready. Otherwise it is stored as well and read in its turn.
Stored records are read in round-robin order over the contexts, at most
one per cycle, in every cycle in which the post FIFO has a place left after
the read of the cycle before. Without the rule, in-order records arriving at
the rate the FIFO drains could take its last place in every cycle and hold a
stored record back without a limit. The assertion ``StoredReadInTurn``
checks that a ready stored record is read within ``NX`` cycles that have
such a place. The expected number of a context returns to zero when the
context is enabled.

The two slots of a core drain in any order, older first, and each of the
three exits (result write, record without a write, key packet) takes the
older slot that qualifies. A slot that waits for the key port therefore
never holds up the other one. The fill pointer moves to the free slot only
while its own slot is taken, and the core writes result words only into a
free slot, so the pointer never moves under a result.

A secret result never goes to the DMA. One packet engine reads it word by
word into a four-entry word FIFO that clears each entry as it leaves. Once
the last word has left the FIFO, the slot clears one row of both banks per
cycle for ``3*FW/2`` cycles and then reads row 0 back, ``3*FW/2 + 1`` cycles
in all. Only then does the job's record enter the reorder path, as a result
without a memory write. Each slot has its own pair of banks, so the core can
fill the other slot during the clearing. The packet length and data follow
the key port rules of the interface specification, and the data is forced
to zero when the core left no result fields (``write_data`` clear).

Every result carries the even parity of its job token and a second copy of
the routing fields (``slx_route_t``: context, sequence number, interrupt
flag, secret flag and key ID). The core takes both from the staged job as it
takes the job, independently of the token copy that it offers later.
``slx_cpl_token``
checks the offered token against its parity where ``slx_cpl_slots`` takes the
result.

- The parity is reduced from the port into a single flop, and the route is
  registered beside it. Neither enters the ready, the slot state or the
  entry in the cycle of the take.
- In the next cycle the new entry (slot or bypass) is held back from every
  exit if the check failed. The entry is rewritten as FAULT with no write, a
  one-word status packet and zero iterations, and it takes the context,
  sequence number and flags of the route. The secret flag, the pending key
  packet and the aborting flag of the slot are reloaded from the route.
- A result whose check passed is offered in the next cycle as before, so
  the check costs no cycle.

A single upset can hit the token or the route, but not both, so a failed
check always has a good route and the record still goes out exactly once, in
order, to its own context. An upset of the route alone is never read. The
tag and index of such a record are those of the token as it was taken.

A stalled result stream must not hold up the records of an aborting
context, so two paths avoid the packet engine's queue:

- An ABORTED result takes no slot. It waits in a per-core bypass register
  until its record has entered the merge and, for a secret job with a key
  ID, its packet (ID, status and length) has entered a status queue of
  ``KeyIds`` entries. Both steps take a cycle or a few, whatever the key
  manager does. ``slx_key`` keeps the ID in use until the packet has
  passed, so the queue cannot overflow. The engine alternates between the
  queue and the slots.
- A secret slot whose context is aborting posts its record at once and
  keeps its packet and clearing. The slot is freed when the clearing ends,
  without a second record. A slot already being cleared, or whose packet
  has been cut at its deadline, posts as usual after the clearing.
- A secret job cancelled from staging arrives on the error path with
  ``key_valid`` set when its request was granted. Its packet waits in a
  register in front of the status queue, which takes it in turn with the
  bypass registers of the cores. While that register is full, the error
  path accepts no further job, for at most ``NC + 1`` cycles. A job
  without ``key_valid`` sends none.

Each slot keeps a registered copy of ``abort_i`` for the context of its
entry, so a slot posts early from the second cycle of ABORTING through the
first cycle after it. When a result fills the slot, the flag is loaded from
the context of the new result. A context leaves ABORTING only once all of
its records have been written, so a stale flag can only meet a slot whose
record was already posted, except when the context moves from ABORTING to
ERROR. In that case a record can still be posted ahead of its packet in the
next cycle. The assertion ``EarlyOnlyWhenAborting`` checks that every early
offer has its context aborting in the cycle before.

Every output of ``slx_cpl`` is driven from registers alone, with no path
from an input port. Each port has 30% of the period outside the unit, and
input delays count from a clock pin inside it, so such a path has little
time left for logic. Besides the registered aborting flag, this takes the
following:

- A result write response is registered before it enters the merge, which
  keeps ``wr_done_valid_i`` off ``err_ready_o``. Its record reaches the
  reorder storage a cycle later.
- The error path is held off while a cancelled job's packet waits, as
  above, whatever the fields of the offered job.
- ``res_done_ready_o`` does not look at the offered status. In the first
  cycle of an offer, the result is taken only when both its slot and the
  bypass register are free. Its status is registered, and from the second
  cycle on it picks the bypass (ABORTED) or the slot (any other status), so
  an ABORTED result waits at most one cycle for a slot that it does not
  need. The route follows the registered status, which is the offered one,
  because the core never changes a result while it offers it.

slx_key
~~~~~~~

.. code-block:: systemverilog

   // parameters NUM_CORES, NUM_CTX
   input  logic            [NX-1:0]    abort_i,
   input  logic            [31:0]      key_timeout_i,
   output logic                        dropped_o,        // one pulse per dropped word
   output logic                        abandoned_o,      // one pulse per abandoned packet
   // staging slots, one request and one word channel per core
   input  logic            [NC-1:0]    stage_req_valid_i,
   ...                                                   // slot, ctx, handle, words
   output logic            [NC-1:0]    stage_grant_o,
   output logic            [3:0]       stage_grant_id_o,
   output logic            [NC-1:0]    word_valid_o,
   input  logic            [NC-1:0]    word_ready_i,
   ...                                                   // slot, operand, index, data, last
   output logic            [NC-1:0][1:0] fail_o,
   // result words from slx_cpl
   input  logic                        res_valid_i,
   output logic                        res_ready_o,
   ...                                                   // id_valid, id, data, last, status
   output logic                        res_drop_o,       // word discarded after its deadline
   // and the key port of slx_top

``slx_key`` keeps an entry per staging slot (``2*NUM_CORES``) and a table of
the 16 IDs. A round-robin pick among the cores' slots that need an ID grants
the lowest free ID and loads the single request register, in the same cycle
as the grant. An ID stays in use until the last word of its result packet
has left or been discarded. The staging slots and result slots hold at most
four IDs per core, so 16 IDs cover four cores. The status-only packet of an
ABORTED job takes no slot and keeps its ID until it is sent or abandoned, so
while the key result stream is stalled such packets can hold every ID, and a
request then waits for the result timeout to free one. The search skips the ID of a
word waiting on ``key_in``, because that word can belong to the request that
last held the ID. With four cores and every other ID in use the grant then
waits for the word to be taken.

- Operand words enter a two-entry FIFO, so ``key_in_ready_o`` is a flop. The
  head is looked up by ID, counted against the entry's ``2*ceil(w/64)``
  words and sent to its core with the slot, operand, word index and the
  operand's final-word flag. A word that breaks framing or carries
  ``error`` ends the entry and pulses ``fail_o`` for its slot.
- A word records on arrival whether its ID was open and the ID's issue bit,
  which flips on every grant of that ID. It is dropped unless both still
  match at the head, so a late word cannot reach a later request that
  reuses the ID while the word waits behind a stalled core.
- Each entry has a down-counter loaded with KEY_TIMEOUT at the grant. At zero
  the entry ends with ``fail_o``. An abort of the entry's context ends it
  without ``fail_o``, because the slot sees the abort itself.
- A request still in the request register when its entry ends is withdrawn.
  Its ID stays in use until the job's status-only result passes through,
  which is then discarded, as is the result of a job that never got an ID.
- The result stream passes straight from ``slx_cpl`` to the port, with no
  storage in ``slx_key``.
- One down-counter times the packet on the result stream. While no packet
  is open it is loaded with ``max(KEY_TIMEOUT, 1) - 1`` in every cycle, and
  the first offered word of a packet whose ID was sent opens the packet, so
  the counter reaches zero in the deadline cycle. At zero,
  ``key_out_valid_o`` is masked, ``key_out_data_o`` is forced to zero and
  ``res_ready_o`` is forced high. The rest of the packet then leaves the
  word FIFO of ``slx_cpl_key`` at one word per cycle, each marked by
  ``res_drop_o``. The FIFO refills as after a taken word, so the discard has
  no gaps, and the pop of the final word frees the ID as for a sent packet.
  ``abandoned_o`` pulses in the next cycle.
- ``slx_cpl_key`` sets a flag on the first dropped word of a packet and
  clears it when the next packet starts. From the cycle after that word,
  ``cut_o`` keeps ``slx_cpl_slots`` from posting the slot's record early. It
  is taken from the flag to keep ``key_drop_i`` off the post and error-path
  readies, which it put 99 ps past the clock at the slow corner. The flag goes
  with the packet end, where it turns a DONE record of the slot into
  KEY_ERROR. The record is then posted after the clearing as usual. Packets
  from the status queue have no slot and change no record.

The deadline counts from the first word, so a packet longer than KEY_TIMEOUT
words is cut even when the key manager takes a word in every cycle.

The stage raises no key request for a slot whose context is aborting in that
cycle, and ``slx_key`` asserts that it grants no ID to an aborting context.
``slx_ring`` does not dispatch any job to a core whose ``core_halted_i`` bit
is set.

Reduction core
--------------

The core's state machine in ``slx_seq`` runs LOAD, PRE, ITER, POST, CHECK and
HANDOFF, with RERUN once after a checker mismatch or watchdog expiry, and
ZEROIZE before the HANDOFF of a secret job.

- LOAD and PRE overlap. The stage words shift into ``a0`` and ``b0`` from
  the top, and ``slx_cpa`` forms ``3*a0`` and ``3*b0`` on its two lanes,
  whose words shift into their registers a fixed number of cycles later.
  ``slx_chk`` folds the words of ``a0`` and ``b0`` into residues.
- ITER applies one update per cycle. ``slx_ctl`` drives the one-hot selects
  of ``slx_red`` from registers, one copy per 64-bit slice, and computes the
  next cycle's selects from the exact low bits of every candidate.
- POST reads the carry-save state out a word per cycle by a shift select:
  ``a + b`` (POST 1), then ``u + y`` and ``m + n`` (POST 2), then the
  inverse candidates for INV (POST 3). The CPA writes the result words into
  the result slot. ``slx_chk`` folds the lane outputs of POST 1 and POST 2,
  and every word at the result write port.
- CHECK compares the residue identity and the written fields. HANDOFF posts
  the result and releases the stage slot.

``slx_seq`` is split in two. It keeps the state machine, the held job, the
compared copies and the debug halt, and ``slx_seq_decode`` decodes the
commands to ``slx_red``, ``slx_cpa`` and ``slx_chk`` from the state, the pass
and the pass counter. The decode also holds the registered power residue of
the port check and the registered weight of the first SUM word, whose
inputs are fixed from dispatch. Both keep the substitute flag and the common
power off the paths into the residues of ``slx_chk``.

Between the post check and the first result word the job waits in SQ_SLOT
for a free result slot. Both slots can hold secret results of other
contexts behind a stalled key port, so an abort of the job's context ends
the wait and the job leaves as ABORTED through SQ_ABORT, with ZEROIZE for a
secret job. Once SQ_PASS has started the job completes with its real status.

The zero flag, the loop count and the iteration count are each kept in two
copies that compute their next values from their own state and are compared
at POST. A constant-time run ends when its count reaches the bound or passes
it, and POST fails a run whose count is not the bound plus the zero lag. The
watchdog covers both modes. LOAD has no watchdog, so a load whose word
counter passes the last word and the CPA drain fails at once and reruns.

The operand substitute flag of a constant-time job with a bad operand is
also kept in two copies. They are set only at dispatch and again from the
held job on a rerun, so an upset of one copy cannot follow into the other.
They are compared at POST, which fails the run, and in every pass and in
FINISH, where a mismatch ends the job as FAULT with no write. Without the
second copy an upset of the flag in ITER turned a valid job into a
substituted one whose zero result passed every check.

A parity bit over the job token is taken when the
job is taken, and a parity error or a mismatch between the held token and the
result token ends the job as FAULT with no write. The parity of the token
copied into the result and a copy of its routing fields are also taken from
the stage with the job, and travel with the result to ``slx_cpl``.

``slx_ctl`` checks its own control state, because an upset of the op in
flight or of delta can leave a valid but different Bezout pair that the
residue check accepts.

- The op register must be one-hot.
- Delta carries a parity bit that is predicted from the same op as delta
  itself. The parity of each of the eight precomputed steps is picked by the
  op in flight, beside the step. Delta is not compared in the cycle of the
  INIT op, which reloads it.

A failed check sets a sticky flag (``upset_o``), which the INIT and clear
commands reset. ``slx_seq`` reads it at POST, where it fails the run like a
count mismatch, so the job reruns once and then ends as FAULT. The flag is a
register and feeds nothing but the post check, so the checks stay off the
select path. An upset in the cycle of the post check is not seen, but by then
op and delta no longer reach the state.

The core does not check the token once the result is offered in SQ_RESULT,
and the offered result never changes before it is taken. An upset of the
token while it is offered, the cycle of the transfer included, is caught by
the token check of ``slx_cpl``.

Residue checker
~~~~~~~~~~~~~~~

``slx_chk`` keeps residues modulo ``p = 2**61 - 1`` in carry-save form. A
word of weight ``2**(64*i)`` is rotated by ``3*i mod 61`` bits before it is
added, and the top word of a negative value adds ``-2**(64*n)`` as an extra
row. The residues come from two places.

- The lane folds take ``a0`` and ``b0`` as they are loaded, ``a + b`` from
  lane A in POST 1, and the final coefficients ``cu`` and ``cm`` from the two
  lanes in POST 2. The identity ``cu*a0 + cm*b0 = |a + b|`` is checked on
  them with two digit-serial products.
- The port folds take every word on ``res_wr_data_o``, which is the last
  core register before the result RAM of ``slx_cpl``. The field and the
  weight come from ``res_wr_addr_o``, so the residue follows what the slot
  holds, and a write of word 0 restarts the field because a later pass may
  overwrite it. A bit per word records which words were written.

When the last pass ends, each written field is compared with the residue it
must have:

===========================  ================================  ===========================
Job                          Field 0                           Fields 1 and 2
===========================  ================================  ===========================
XGCD                         ``|a + b| * 2**z``                ``cu`` and ``cm``, swapped
                                                               back when the stage swapped
INV, invertible              ``c + k*M`` by the inverse check  not written
INV, not invertible          ``|a + b| * 2**z``                not written
Constant-time operand error  zero                              zero (XGCD)
INV with ``M = 1``           zero                              not written
===========================  ================================  ===========================

The compare subtracts the expected residue in carry-save form and tests for
zero without a carry chain (``s + c`` is 0 mod ``p`` when ``s ^ c`` is all
ones or ``s`` and ``c`` are both 0 or both all ones). A field that must be
written but has a word missing, or a write outside the slot, also fails. A
failure of any compare is treated as a checker mismatch, so the job reruns
once and then ends as FAULT with no result written. The compare is
registered, so the handoff comes at least one cycle after the last write.
Apart from ``port_required_i`` the compare reads registers only. The residue
of g is rotated by the common power (``power_residue_i``) and complemented
unless ``sign_i`` is set, into a register of its own (``g_sum_q`` and
``g_carry_q``), and the field expectations (``port_expect_i``) are
registered beside it (``expect_q``). These inputs therefore reach
``port_ok_o`` a cycle later than the port residues do. The power is fixed
from dispatch, and the sum residue, the sign and the expectations are fixed
from the end of POST 1, at least one pass before the compare is read, so no
cycle is added.

Upsets in the CPA output registers, the lanes after their fold and the word
buffer change the port residue and are reported. The result RAM of
``slx_cpl`` and its read path to the AXI write data and the key port are
outside the core and are not covered by the residue check.

Zeroization
~~~~~~~~~~~

A secret job enters ZEROIZE from FINISH, FAIL (after the second failure),
ABORT or straight from dispatch, and the result is offered only when ZEROIZE
ends. ZEROIZE issues the sweep's clear commands for ``Z_core`` cycles: the
reduction selects clear ``a``, ``b`` and the Bezout variables, ``a0``,
``b0`` and their triples clear at once, delta and the zero-seen flag clear
on the clear command, and ``slx_chk`` clears its residues and its state. The
word buffer cannot be cleared in place, so it is emptied, filled with
``2**ceil(log2(FW + 4))`` zero words and emptied again, which fixes the
length at ``Z_core = 2**ceil(log2(FW + 4)) + 2``. During ZEROIZE
``slx_seq`` clears the counts, signs and flags taken from the data, and in
its last cycle the stage facts of the held job, with the job parity
recomputed. The iteration count of a secret result is zero.

``zeroize_end`` marks the last ZEROIZE cycle. ``slx_seq``, ``slx_red``,
``slx_ctl``, ``slx_cpa``, ``slx_cpa_lane`` and ``slx_chk`` each assert that
their state is zero in the following cycle, the word buffer entries
included. ``secret_o`` is high from dispatch of a secret job until its
handoff, which covers ZEROIZE.

Debug halt, step and readout
----------------------------

``slx_regs`` keeps one halt bit and one waiting step per core and sends them
to the core in ``slx_dbg_req_t``, together with DBG_SELECT and a one-cycle
select pulse. The halt bits are cleared one cycle after a core's permission
drops, so the core never waits on a bit that software can no longer clear.
The same bits go to ``slx_ring`` as ``core_halted``.

``slx_ring`` picks a core one cycle before the job is offered to its stage,
so a halt written in the cycle of the pick would meet a secret job already on
its way. A DBG_CTRL write is therefore performed one cycle late. In that
cycle a halt being set is already ORed into ``core_halted``, which keeps the
pick off the core, and a secret job picked a cycle earlier shows on
``secret_offer_i``, which refuses the write. ``slx_top`` asserts that no
secret job is staged on a core whose halt bit is set.

We halt by holds, not by a clock enable. While the halt bit is set and the
run is open, ``slx_seq`` issues CMD_HOLD in INIT and ITER where it would
issue CMD_ITER (a bubble). A step lets exactly one CMD_ITER through and is
acknowledged by ``step_taken``. The run is open in INIT, and in ITER until
the constant-time bound is reached or, in fast mode, until the raw zero flag
has been seen. The core reports ``halted`` after three bubbles in a row,
when no update is in flight and the state is stable.

Bubbles disturb two things that assume one update per cycle:

- The zero flag of ``slx_red`` describes the state of the previous cycle.
  ``slx_ctl`` now forces holds from a flag aligned to updates rather than
  cycles. It remembers the flag from before the last update that changed the
  state (``zero_before``) and from before the update before that
  (``zero_lagged``), so the two lag updates are applied however the bubbles
  fall. The same flag ends a fast run in ``slx_seq``. Without bubbles it is
  the registered flag itself.
- The loop count advances only on cycles that are not bubbles, so the
  constant-time bound and the watchdog count updates. The iteration count
  taken at the first zero subtracts two less the bubbles of the last two
  cycles.

``slx_dbg`` converts the selected word. A conversion starts when the core is
halted and is restarted by the select pulse or by the end of the halt. It
walks the 32-bit chunks of the selected pair from chunk 0 up to the word
asked for, one chunk per cycle, through a registered select per group of
eight chunks, a group select and a 32-bit add with the carry kept. The
chunk picks are registered once per group, so no select line drives more
than 64 bits. At W = 1,024 a word is ready at most 38 cycles after the
conversion starts, and at W = 2,048 at most 70 cycles.

A held pair is not static. Every cycle the hold path passes it through the
half adder of the shift correction, so carries move up one bit per cycle
while the value stays the same. The chunks of one conversion are sampled in
consecutive cycles, so a carry that leaves chunk ``j`` (both vectors set in
its top bit) reaches chunk ``j + 1`` exactly when that chunk is sampled.
``slx_dbg`` drops that carry from the chunk sum to count it once. The top
chunk holds bit W and the two top bits that the hold folds into the sum
vector, so it is read as a snapshot, and the words above it are the sign of
its result. Registers 6 to 8 (delta, count and job) are taken directly.

The readout only reads the state vectors, so the state, the zero detect and
the counters are left as they were.

Timing and layout
-----------------

The engine runs on one 575 MHz clock (1,739 ps). ``make synth`` runs
``syn/synth.sh`` once for each check below. The script maps the design with
Yosys to the ASAP7 RVT cells, times it with OpenSTA at the slow corner before
placement (ideal clock, no wire load) and fails on a failing endpoint, or
on a worst slack of INF, which means that no path was timed. The worst slack
of every check is given with the measured results of the README.

===========================  ==================  ====================  ==============================================
Check                        Top                 Parameters            Settings
===========================  ==================  ====================  ==============================================
``synth_ctl_w1024``          ``slx_ctl``         W = 1,024
``synth_bezout_w1024``       ``slx_red_bezout``  W = 1,024             ``SYNTH_ABC=fast``
``synth_red_w1024``          ``slx_red``         W = 1,024             ``SYNTH_ABC=fast``,
                                                                       ``SYNTH_BLACKBOX=slx_red_bezout``
``synth_core_w128``          ``slx_core``        W = 128               ``SYNTH_BLACKBOX=slx_red_bezout``
``synth_top_w128_c1``        ``slx_top``         W = 128, one core
``synth_top_w1024_c2``       ``slx_top``         W = 1,024, two cores  ``SYNTH_HIER=1``,
                                                                       ``SYNTH_BLACKBOX="slx_red_bezout slx_csa"``
``synth_top_w1024_c2_fast``  ``slx_top``         W = 1,024, two cores  ``SYNTH_HIER=1``, ``SYNTH_ABC=fast``
===========================  ==================  ====================  ==============================================

- By default every unit of ``slx_top`` and of ``slx_core`` stays a module
  of its own with the logic below it flattened, so the report lists cells
  per unit. ``SYNTH_HIER=1`` keeps every module.
- ``SYNTH_BLACKBOX`` leaves the named modules as black boxes.
- ``SYNTH_ABC=fast`` replaces the stock abc script of the flow with the
  single mapping pass of ``syn/abc_fast.script``, because the stock script
  takes hours on the wide datapath.
- When ``slx_ctl``, ``slx_red``, ``slx_red_bezout`` or ``slx_core`` is the
  top, a port that a flop drives in the full design gets an input delay of
  100 ps. Every other port keeps 30% of the period.

Flattened, ``slx_core`` at W = 1,024 does not finish technology mapping in an
hour, so at that width the iteration and control paths are also timed unit
by unit, and the whole engine is mapped with its hierarchy kept. Under the
stock script the Bezout variables and every carry-save adder are black
boxes. Under the lighter script the whole engine is mapped, ``slx_core``
with its Bezout variables and adders included.

Inside a Bezout variable at W = 1,024 the state-to-state path through the
candidate trees, the late select and the shift correction has +1,014.5 ps,
and the path from the select copies +995.3 ps. The ports that feed the
partner variable's mux have +658.7 ps against 30% of the period. The
checker residues are the tightest paths of the core, because the sequencer
state selects the fold weight ahead of four 61-bit rotations and three
carry-save levels. The weight of the first SUM word is registered in
``slx_seq_decode``, because the path from the common power and the
substitute flag through its mod-61 reduction and these levels does not fit
in one cycle at W = 1,024. No path crosses a unit of ``slx_core``
unregistered except the flop-driven ports and ``cmd_i``, which keep 30% of
the period in the unit runs.

The layout flow (``make pnr``) takes one unit at a time through the stock
OpenROAD flow from ``syn/config.mk`` and ``syn/constraint.sdc``, with
``DESIGN`` naming the unit, and ``scripts/pnr_check.py`` fails a unit on a
missing figure, an unrouted net, a router DRC violation, a negative setup
or hold slack at WC or BC, or a slack of INF, which means that no path was
timed. It also reads the constraints that the flow writes with the routed
netlist, and fails a unit where a port bit other than the clock lacks an
explicit minimum or maximum delay, because such a port drops out of the
slack figures without a warning. ``make synth`` and ``make pnr`` fail on
every failing check, including one that the known issues name.

The units of ``slx_core`` run at W = 64, because ``slx_core`` at that width
is already 74,156 cells. Six AO and OA cell families are left out of
synthesis for every unit. Their five or six input pins sit on the gate pitch
and reach three or four M2 tracks each, and the stubs of neighbouring pins
meet end to end, which made M2 end-of-line keep-out the largest class of
first-pass routing violations. In ``slx_ctl`` this cut the routing CPU time
from 10.6 to 6.5 minutes at the same area.

The unit constraints differ from a chip boundary in five ways:

- Input delays are taken from the clock pin of a flop inside the unit
  (``-reference_pin``), because the partner flop sits on the same clock
  tree.
- A port that a flop of another unit drives directly in ``slx_top`` gets the
  fast-corner clock-to-q of that flop as its minimum input delay (36.5 ps for
  the reset flop, 46.2 ps for the data flop). The ports are listed per unit
  in ``syn/constraint.sdc``. Every other port keeps 20 ps.
- The unit reset has a minimum input delay of 100 ps, a clock-to-q and four
  buffers of the top-level reset tree.
- Hold is repaired to a margin of 5 ps (10 ps in ``slx_cpa``, ``slx_ctl``,
  ``slx_regs``, ``slx_key``, ``slx_seq`` and ``slx_dma``, and 15 ps in
  ``slx_cpl``), and hold repair may add buffers up to 60% of the instances.
- At the clock pins of the register-file macros hold is repaired against
  80 ps of clock uncertainty instead of 50 ps. In ``slx_cpl`` the routed
  leaf net to these pins added about 25 ps of clock delay that the
  global-route estimate did not show. The pin uncertainty is removed after
  each repair (``syn/repair.tcl``), so the signoff figures use the SDC as
  it is.

Hold repair puts a buffer on nearly every enabled flop, because the path
from its own Q through the enable mux back to D has only +2 to +4 ps of hold
slack under the 50 ps clock uncertainty. The buffer count therefore follows
the number of enabled flops in FIFO, RAM and job storage.

Each unit is laid out with ``scripts/pnr.sh UNIT``, and the README's layout
table gives the instances and slacks of every unit at WC and BC. ``slx_key``,
``slx_ctl``, ``slx_seq`` and ``slx_dbg`` are placed at 45% utilization with
a placement density of 0.55, the other units at 30% and 0.40.

``make pnr`` ends with the synthesized ``slx_top`` at W = 128 in Icarus
(``scripts/gate.sh``). From X, every control output is known through reset,
the clearing sweep and the configuration writes. One XGCD job then runs from
two random power-up states of the flops without reset. It is not run from
X, because the netlist passes on the X of inputs that are not selected.
Synthesis shares a tree bit between the two select lines of the shift-by-3
candidates and builds ``sel[8] & !z | sel[12] & z`` as one OA21 cell, which
is 0 for either value of z but X in three-valued simulation while both
selects are 0. The RTL reads only the selected line, so this is pessimism
of the simulation, not an unloaded register.
