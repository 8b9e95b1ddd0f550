==========================
Geldrop-RDMA Architecture
==========================

The engine is built around two context pipelines that own the per-QP state.
Pipeline A runs the responder side of every QP, pipeline B the requester
side. Everything else either feeds events into them or acts on what they
decide. Received packets are parsed and checked at line rate, their payload
is held in a receive cell buffer and placed into host memory while the
pipeline tracks sequence numbers. On the send side a scheduler picks ready
QPs round robin, reads payload into a transmit cell buffer, and a framer
builds the frames. One AXI4 master carries all host-memory traffic for nine
clients.

What can be observed at the ports is specified in *Geldrop-RDMA Interface
Specification*, and the features that this version leaves out are listed
in its section *Not built in this version*. This document describes how
the engine is built. Latency figures below are the exact figures of the
units as built, and the two latency targets are derived from them.

Block diagram
=============

::

        rx_axis                                                 tx_axis
           |                                                       ^
           v                                                       |
    +---------------+   +----------+   +---------------+   +---------------+
    | gdr_rx_parser |-->| rx cells |-->| gdr_placement |   | gdr_tx_framer |
    +---------------+   +----------+   +---------------+   +---------------+
           |                                   ^              ^    ^    ^
           v                                   | requests     |    |    |
    +-----------------+ requests +-------------------+        |    |    |
    | gdr_mem_protect |--------->| pipeline A        |        |    |    |
    | receive check   |          | gdr_rsp_seq       |        |    |    |
    +-----------------+          +-------------------+        |    |    |
           |                       |    |    |  ^             |    |    |
           |                       |    |    |  |  +-------------+ |    |
           |                       |    |    +--|->| gdr_ack_gen | |    |
           |                       |    |       |  +-------------+ |    |
           |                       |    |       |  +-----------------+  |
           |                       |    +-------|->| gdr_read_atomic |  |
           |                 error |            |  +-----------------+  |
           |                events v            | error events          |
           | ACKs, responses +-------------------+                      |
           +---------------->| pipeline B        |                      |
                             | gdr_retx          |                      |
                             | gdr_send_sched    |                      |
                             +-------------------+                      |
                                |  jobs     ^ doorbells                 |
                                v           |                           |
                             +-------------------+   +----------+       |
                             | gdr_send_sched    |-->| tx cells |-------+
                             | transmit side     |   +----------+
                             +-------------------+

    Around them: gdr_ctx_cache (tags, misses, pending lists, banks of both
    pipelines), gdr_doorbell, gdr_timer_wheel, gdr_rate_limiter,
    gdr_completion, gdr_regs and gdr_dma, which carries every host-memory
    access.

Units
=====

.. list-table:: Units
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Job
   * - ``gdr_rx_parser``
     - Checks Ethernet, VLAN, IPv4 or IPv6, UDP and the transport header at
       one header every two cycles, runs CRC-32 over 512 bits a cycle, writes
       payload cells, emits HEAD, TAIL and FULL events in stream order and
       counts each drop reason
   * - ``gdr_pkt_buffer``
     - 1,024 cells of 64 bytes with a free list and per-packet cell chains.
       One instance receives, one transmits.
   * - ``gdr_mem_protect``
     - Region table, receive check of ``rkey`` ahead of pipeline A, the
       512-entry translation cache and its page-table reads
   * - ``gdr_ctx_cache``
     - Tags, miss entries, pending lists, fills and write-backs, the context
       banks, and pipelines A and B with forwarding
   * - ``gdr_rsp_seq``
     - Execute stage of pipeline A: window classification, duplicates,
       commits, ACK and completion requests, placement tickets, the pool of
       256 out-of-order bitmaps and the SACK range search, SEND receive
       WQEs, receive completions and the receive-queue flush, and the 256
       message-end records with the completion order queue
       (``gdr_rsp_msgend``)
   * - ``gdr_recv_queue``
     - Receive WQE prefetch into a buffer of 64 entries shared by every QP,
       up to four per QP, one 64-byte read per WQE, and reclaim of entries
       that idle QPs hold
   * - ``gdr_recv_park``
     - Eight lanes that hold the packet events of a QP whose SEND waits for
       its receive WQE, and replay them into pipeline A
   * - ``gdr_placement``
     - Realigns payload to its host address, splits it at page and 4 KB
       boundaries, translates and writes it with byte strobes, and publishes
       the oldest ticket still waiting for write responses
   * - ``gdr_ack_gen``
     - Builds ACK, NAK and CNP descriptors, and times coalesced ACKs
   * - ``gdr_doorbell``
     - AXI4 doorbell slave, decodes send, receive and CQ doorbells
   * - ``gdr_send_sched``
     - Send doorbells, WQE fetch and the shared WQE buffer, the ready set
       and round robin, the execute stage of pipeline B for sends, and the
       transmit side that reads payload into transmit cells
   * - ``gdr_retx``
     - Execute stage of pipeline B for ACKs, responses, timers, errors and
       retransmission: go-back rounds, selective resends, confirm verdicts,
       retry limit, the completion walker, requester completions and error
       flushes, the retransmission bitmap pool, SACK marking and the hole
       search.
   * - ``gdr_read_req``
     - Outstanding READ and atomic requests at the requester: 64 entries
       with generations, response bitmaps, placement requests, retirement
       and the walk of missing ranges
   * - ``gdr_timer_wheel``
     - Retransmission timeouts for every QP with data outstanding
   * - ``gdr_rate_limiter``
     - Per-QP token buckets kept in REQ: the CNP cut, the recovery, the
       refill and the grant each scheduler turn carries, and the pacing
       wheel that releases limited QPs at their deadlines
   * - ``gdr_read_atomic``
     - READ responses (32 entries) and atomics, with their own translation,
       DMA and transmit-cell traffic, and answers from replay records. Fed
       by the sequence tracker through ``gdr_rsp_rdat``.
   * - ``gdr_completion``
     - CQ table, completion writes in order behind the placement tickets,
       MSI vector table
   * - ``gdr_tx_framer``
     - Serves four descriptor classes by priority, builds headers, the IPv4
       checksum and the transport header checksum, appends CRC-32
   * - ``gdr_dma``
     - AXI4 master: client arbitration, one ID per client, outstanding
       limits, W order, read-data routing
   * - ``gdr_regs``
     - AXI4-Lite register file, indirect tables, counters, the tick count

Shared pieces live in ``rtl/common``: the package ``gdr_pkg`` with every
format as a packed struct, ``gdr_crc32_512``, the RAM wrapper
``gdr_ram_1r1w``, FIFOs, a skid buffer, a round-robin arbiter and the reset
synchronizer.

Clock and reset
===============

The engine has one clock, ``clk`` at 533 MHz (1.875 ns). ``rst_n`` is
synchronized on release by ``gdr_reset_sync`` in the top level, and every
unit uses the synchronized reset. Each unit that owns a free list or a tag
array clears it in an initialization sweep and raises its own
``init_done``. The top level ANDs them into STATUS.INIT_DONE and holds every
ready output low until it is set. The longest sweep is the packet buffer's,
which takes 1,025 cycles for its 1,024 cells. The context cache clears its
256 tag sets in 256 cycles. The 4,096 timer entries are handed out from a
counter first and from their free list after, so the timer wheel needs no
sweep and is ready one cycle after reset.

Context cache and the two pipelines
===================================

Lines and banks
---------------

A context line is 512 bytes in host memory, of which the engine uses the
first 320. In the cache it is split by
owner into banks indexed by slot (1,024 slots, four ways, 256 sets indexed
by QPN bits 7:0).

.. list-table:: Context banks
   :header-rows: 1
   :widths: 12 26 20 20 22

   * - Bank
     - Contents (``gdr_pkg``)
     - Size
     - Written by
     - Read by
   * - CFG
     - ``gdr_cfg_t``, line bytes 0 to 63
     - 1,024 x 512 bits, kept twice
     - Fills and MODIFY only
     - A and B, each its own copy
   * - RSP
     - ``gdr_rsp_t``, bytes 64 to 127
     - 1,024 x 512 bits
     - Pipeline A
     - Pipeline A, write-backs
   * - REQ
     - ``gdr_req_t``, bytes 128 to 255
     - 1,024 x 1,024 bits
     - Pipeline B
     - Pipeline B, write-backs
   * - REC
     - ``gdr_rec_t``, bytes 256 to 319
     - 1,024 x 512 bits, beside RSP
     - Pipeline A
     - Pipeline A, write-backs

Logically the banks form one context RAM with byte lanes and two ports,
port A for the receive side and port B for the send side. It follows the
lane rules of the reference *H2.6 Byte-Lane Collision Resolver* (its "RAM
rule" table, mode 0): each lane is decided on its own, a lane written by
one port takes that port's byte, a lane written by both ports on one edge
takes port A's byte, and a lane nobody writes keeps its byte. The ownership
table gives every lane to one writer, so a lane written by both ports is a
design error. The cache's checker asserts it never happens. Each bank is a
one-read, one-write array behind ``gdr_ram_1r1w``, and CFG is kept once per
pipeline, so no bank needs a third port. A fill writes CFG, RSP and REC
through an issue slot of pipeline A and CFG and REQ through an issue slot of
pipeline B. A write-back reads RSP, REC and REQ the same way.

Pipeline stages
---------------

Each pipeline starts at most one operation a cycle and performs a
read-modify-write of its own bank.

.. list-table:: Pipeline stages (plan)
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - Issue
     - Arbitrate between the receive path, the fill engine and the other
       clients. Read the set's tags.
   * - Lookup
     - Compare tags, choose the way, or send the operation to the miss
       logic
   * - Read
     - Read the slot in the pipeline's banks (one cycle)
   * - Forward
     - Replace the bank data with the newest value of any operation on the
       same slot further down the pipeline
   * - Execute
     - Present the operation and its context to the execute unit, which
       answers the next state in the same cycle. The cache registers it,
       writes it and forwards it.

An operation accepted from a client reaches the execute stage
``CTX_ISSUE_TO_EXEC`` (4) cycles later on a hit with no contention. The
execute unit's loop from its inputs to its next-state output is kept one
24-bit compare-and-add deep, so that two operations on one QP can run in
consecutive cycles. Everything that does not feed the next state is
registered and finished after the execute stage. The execute unit holds
its ready high only while its output FIFOs have room for every operation
the cache may already have issued, so an operation never stalls once
issued.

Every operation issued into a pipeline must find room in each queue that
its execute stage may write, and that room is held for it from issue on,
either by the queue's ready (its depth less the operations that may already
be in the pipeline) or by a credit taken at issue. No queue that an
operation waits for may drain only through the same pipeline, because the
operations that would drain it would then wait behind it. The issue stage
of pipeline B therefore chooses the readies by the kind of each operation,
a replay included. Pipeline A has one execute unit and three readies,
also chosen by kind. Only packet events write the placement queue, so only
they wait for ``rspseq_ctx_place_ready``. Placement drains that queue only
while its own error queue has room, and that error queue drains as
``PA_ERROR`` through pipeline A, so the error events must not wait for it.
Placement's write errors carry the aux bit ``ERR_AUX_NAK_SPARE`` and issue
on ``rspseq_ctx_spare_ready``, which leaves out the ACK, CNP and completion
queues. The ACK and completion queues hold their heads until placement has
published the translations of the tickets they cover, and placement
publishes a ticket only as its job queue moves, which needs its writes to
retire, which needs room in its error queue. At execute such an error sends
its NAK only while ``ack_fill`` is at most ``OUT_DEPTH - FREE_MIN``, the
same limit as the ready, so the room held for every other operation is
unchanged. Without the NAK the QP still enters the error state.

An atomic-done event (``PA_ATOMIC_DONE``) issues on the same ready. It
writes the QP's replay record in the line, and its execute stage can write
only the error queue and the receive flush queue (when it is the first
operation after a MODIFY to ERROR). Its READ response table entry is freed
only as the event issues, so it must not wait behind the ACK and completion
queues either.

The receive flush queue is the one queue that these two kinds write and
that drains behind placement. Its walker writes flushed completions into
the completion queue, whose head waits for placement's tickets. The queue
therefore has 256 entries, and ``rspseq_ctx_exec_ready`` closes when more
than ``256 - FREE_MIN - 224`` are used, while ``rspseq_ctx_spare_ready``
closes only above ``256 - FREE_MIN``. While the other operations wait, no
packet takes a ticket, so the write errors still to come are bounded by
the tickets not yet retired: at most 64 not yet translated, the job queue
of 4 and the job held at its gate, the retirement queue of 64 and the error
queue of 4. Each of those
tickets flushes at most one QP, because a QP flushes every posted WQE at
once and a second error finds none left. The atomic-done events still to
come are bounded by the 32 entries of the READ response table. The sum, 169,
is below the reserve of 224.

.. list-table:: Execute readies of pipeline A
   :header-rows: 1
   :widths: 40 60

   * - Operation
     - Waits for
   * - ``PA_RX``
     - ``rspseq_ctx_exec_ready`` and ``rspseq_ctx_place_ready``
   * - ``PA_ERROR`` with ``ERR_AUX_NAK_SPARE`` (placement's write errors),
       ``PA_ATOMIC_DONE``
     - ``rspseq_ctx_spare_ready``: the error queue, the READ and atomic
       hand-over queue and the reserve of the receive flush queue
   * - Every other kind, fills of CFG and releases
     - ``rspseq_ctx_exec_ready``: all of the above with the ACK, CNP,
       completion and tracker completion queues

.. list-table:: Execute readies of pipeline B
   :header-rows: 1
   :widths: 40 60

   * - Operation
     - Waits for
   * - ``PB_RX`` (ACK, NAK, CNP or response)
     - ``retx_ctx_exec_ready``
   * - ``PB_SEND``
     - ``sched_ctx_exec_ready``
   * - ``PB_SQ_DB``
     - ``sched_ctx_exec_ready`` and ``retx_ctx_run_ready``
   * - ``PB_ERROR``, ``PB_RELEASE``
     - ``retx_ctx_run_ready``
   * - ``PB_RETX``, ``PB_CONFIRM``, ``PB_TIMER``, ``PB_RDREQ``, ``PB_CMD``
     - ``retx_ctx_client_ready``

The three readies of the retransmission unit are nested. ``retx_ctx_run_ready``
covers the completion-run queue alone, ``retx_ctx_client_ready`` adds the
timer, error, response, lookup and drop queues, and ``retx_ctx_exec_ready``
adds the job and hole search queues.

.. list-table:: Queues written by the execute stages
   :header-rows: 1
   :widths: 22 26 30 22

   * - Queue
     - Written by
     - Drained by, and what the drainer waits for
     - Room
   * - Retransmission job and hole search queues
     - Parser events, and the other kinds only below the soft limits, which
       the execute stage checks itself
     - The transmit side as confirms free transmit records, and the hole
       expander. Confirms do not wait for these queues.
     - ``retx_ctx_exec_ready``
   * - Retransmission completion-run queue
     - Every kind of pipeline B except ``PB_SEND`` and ``PB_CMD``
     - The completion walker and the completion writer, which wait only for
       host memory writes
     - ``retx_ctx_run_ready``
   * - Retransmission timer queue
     - ``PB_TIMER``
     - The timer wheel, which takes commands while its expiry queue is full
     - ``retx_ctx_client_ready``
   * - Retransmission error queue
     - ``PB_RX``, ``PB_RETX``, ``PB_CONFIRM``, ``PB_TIMER`` and ``PB_RDREQ``
       of a QP that enters the error state, and scheduler errors
     - ``PA_ERROR`` on client 1 of pipeline A, which waits for
       ``rspseq_ctx_exec_ready``
     - ``retx_ctx_client_ready``. Scheduler errors are taken only below a
       margin of that room.
   * - Retransmission response, lookup and drop queues
     - ``PB_RX`` (all three), ``PB_RETX`` and ``PB_TIMER`` (lookups)
     - The request table and placement. The table's lookups wait for nothing
       and its responses only for the placement queue, and a walk that finds
       the missing-range queue full is deferred.
     - ``retx_ctx_client_ready``
   * - Send-queue table events, scheduler errors
     - ``PB_SEND``, ``PB_SQ_DB``
     - The table, and the retransmission unit's error queue under its margin
     - ``sched_ctx_exec_ready``
   * - Scheduler new-job queue (32)
     - ``PB_SEND``
     - The transmit side, as confirms free transmit records
     - A credit taken when a send turn is offered
   * - Missing-range queue (4)
     - ``PB_SEND``
     - WQE re-reads
     - A credit taken when a range is offered
   * - Sequence tracker error queue
     - Request packets that fail their checks or find a failed receive WQE
       read, ``PA_ERROR`` from placement or from the scheduler, and the first
       operation after a MODIFY to ERROR or RESET
     - ``PB_ERROR`` and ``PB_RELEASE`` on client 2 of pipeline B, which wait
       only for ``retx_ctx_run_ready``
     - ``rspseq_ctx_exec_ready``, and ``rspseq_ctx_spare_ready`` for
       placement's write errors and atomic-done events
   * - Sequence tracker placement queue
     - ``PA_RX``
     - Placement, which waits for room in its error queue of four. That
       queue drains as ``PA_ERROR`` on client 2 of pipeline A.
     - ``rspseq_ctx_place_ready``
   * - Sequence tracker ACK queue
     - Every kind of pipeline A. A placement write error writes its NAK
       only below the queue's limit.
     - The ACK generator, once placement has published the translation of
       every ticket the head covers. That waits for placement's job queue,
       which waits for its writes to retire and so for its error queue.
     - ``rspseq_ctx_exec_ready``, which placement's write errors do not
       wait for
   * - Sequence tracker completion queue
     - Packet events that commit, and the receive flush walker
     - The completion writer, once a fenced head's ticket is published as
       for the ACK queue
     - ``rspseq_ctx_exec_ready``. The walker checks the queue's fill
       itself.
   * - Sequence tracker CNP queue
     - ``PA_RX``
     - The ACK generator, which waits for nothing in either pipeline
     - ``rspseq_ctx_exec_ready``
   * - READ and atomic hand-over queue
     - READ and atomic requests, the commits that release held ones, and
       error events as flushes
     - The READ and atomic table. A request took its table entry at
       execute, a release waits only for the table's scan, and a replayed
       atomic answer only for the response queue to the framer, so the
       queue drains without either pipeline.
     - ``rspseq_ctx_exec_ready``, and ``rspseq_ctx_spare_ready`` for
       placement's write errors and atomic-done events
   * - Receive flush queue (256)
     - Any operation of a QP that is in or enters the error state and still
       has receive WQEs to flush
     - The flush walker, which waits for room in the completion queue and so
       for placement's tickets
     - ``rspseq_ctx_exec_ready`` below the reserve of 224, and
       ``rspseq_ctx_spare_ready`` within it
   * - Receive WQE fetch requests
     - ``PA_RQ_DB``, ``PA_RWQE``
     - The receive WQE buffer, which needs a free entry
     - The execute stage starts a fetch only when the queue has a place,
       and the QP's next operation asks again otherwise

The two error queues are the only queues that one pipeline fills and the
other drains. An error event of pipeline A waits for the tracker's error
queue, whose error events wait in pipeline B only for the completion-run
queue, and that queue drains outside both pipelines. No chain of waits
through the two error queues returns to the pipeline it started from, even
when many QPs move to error at once in both directions.

A send writes nothing in the retransmission unit and waits only for the
scheduler. The request table drains the lookup queue by handing missing
ranges to the scheduler, which issues them as sends, so a send that waited
for ``retx_ctx_client_ready`` could close a loop. For the same reason the
receive WQE fetch queue is not part of pipeline A's ready, because its
entries wait for buffer entries that SENDs free in pipeline A. The
scheduler counts the send turns it has handed to pipeline B and the jobs
between its execute stage and the new-job queue, and it offers a send
turn only while that count is below the queue's 32 entries. A send gives
its place back when it executes without a job or when its job leaves the
queue. The queue drains only as fast as confirms free transmit records,
so a confirm never waits behind a send.

Client operations also wait for room in the miss entries and the pending
pool, because they are never dropped. Two entries of each are kept for
client 0 of pipeline B. The scheduler's confirms, missing ranges and
refetch pokes issue there while two of each are free, because an operation
held on that port would hold the turns behind it. The scheduler's turns
(``PB_SEND`` of a WQE, and ``PB_RETX``) issue while two pending entries are
free and need no miss entry. A turn names a QP whose slot the ready set
pins, so it hits, or it joins the pending list of a command that holds the
slot, and it never opens a miss entry. Turns therefore still issue when the
other operations of client 0 hold the last miss entries while they wait
for ways that only turns can free. Doorbells (``PB_SQ_DB`` from the doorbell slave) come on a
client port of their own. When doorbells of QPs that miss in a set whose
four ways are pinned hold every other entry, they wait on that port, and
the turns that end the pins still issue. The waiting doorbell takes a way
once a pin ends or once the cache's eviction request releases one, as
described under "Pinning and victims" below. The doorbell slave holds its
ready low only while the doorbell port holds a record that has not issued.

A received packet that misses is dropped unless it leaves three miss
entries and three pending entries free, the guard of two and one entry of
each for error events. The error events of placement (client 2 of pipeline
A), of the retransmission unit (client 1 of pipeline A) and of the sequence
tracker (client 2 of pipeline B) issue while three of each are free, and
the other clients wait for four. A packet that waits in a list replays only
with room in the placement, error and response queues of its execute
stage, and these queues drain only while those error events issue, so the
error events must never wait for the entries that such packets hold. The
error events themselves replay without waiting for a received packet.
The operations of client 0 can take the two miss entries below the
packets' floor, so a packet that misses while refetch pokes of evicted QPs
hold those entries is dropped.

Pipeline A carries request packets (HEAD, TAIL, FULL), receive doorbells,
receive WQE returns, ACK flushes, error events from pipeline B and QP
commands. Pipeline B carries ACKs, NAKs, CNPs and responses from the parser,
timer expiries, the scheduler's send, retransmission, confirm and doorbell
operations, error events from pipeline A and the internal operation that
writes its CFG copy for a MODIFY. Parser events have
priority, but the other clients get at least one issue slot in four while
they and the parser both wait, so a flood of small packets never starves
fills, timers or the scheduler. The issue stage counts the slots that the
parser takes while an eligible client waits. After three such slots the
next one goes to the clients, and the count starts spent whenever the
parser has nothing to issue, so every burst of parser events begins with a
client slot. A client that waits but cannot issue yet keeps every fourth
cycle idle instead, so a parser flood that holds the miss entries or the
pending pool cannot starve it. When no client waits, the parser takes every slot,
and an idle pipeline accepts a parser event in the cycle it arrives. No
operation reads the other pipeline's dynamic bank. An error found by one
pipeline is carried to the other by an error event.

.. list-table:: Clients of the pipelines
   :header-rows: 1
   :widths: 12 10 30 48

   * - Pipeline
     - Index
     - Client
     - Operations
   * - A
     - parser
     - ``gdr_mem_protect`` receive check
     - ``PA_RX`` for request opcodes
   * - A
     - 0
     - ``gdr_ack_gen``
     - ``PA_ACK_FLUSH``
   * - A
     - 1
     - ``gdr_retx``
     - ``PA_ERROR``
   * - A
     - 2
     - ``gdr_placement``
     - ``PA_ERROR``
   * - A
     - 3
     - ``gdr_doorbell``
     - ``PA_RQ_DB``
   * - A
     - 4
     - ``gdr_rsp_seq``
     - ``PA_ADVANCE``, and ``PA_RX`` replayed from a lane
   * - A
     - 6
     - ``gdr_recv_queue``
     - ``PA_RWQE``
   * - B
     - parser
     - ``gdr_mem_protect`` receive check
     - ``PB_RX`` for responses, ACKs and CNPs
   * - B
     - 0
     - ``gdr_send_sched``
     - ``PB_SEND``, ``PB_RETX``, ``PB_CONFIRM``, ``PB_SQ_DB`` of a refetch
       poke
   * - B
     - 1
     - ``gdr_timer_wheel``
     - ``PB_TIMER``
   * - B
     - 2
     - ``gdr_rsp_seq``
     - ``PB_ERROR``
   * - B
     - 3
     - ``gdr_retx``, from the outstanding-request table
     - ``PB_RDREQ``
   * - B
     - 4
     - ``gdr_send_sched``, doorbells
     - ``PB_SQ_DB``

Pipeline B's execute stage is shared. ``gdr_send_sched`` answers
``PB_SEND`` and ``PB_SQ_DB``, and ``gdr_retx`` answers ``PB_RX``,
``PB_RETX``, ``PB_CONFIRM``, ``PB_TIMER``, ``PB_ERROR`` and ``PB_RDREQ``. After every
pipeline B write the cache shows the slot, the QPN and the REQ value
written, from which the scheduler keeps its ready set.

Misses and pending lists
------------------------

A lookup that misses takes one of 16 miss entries and reads the line in one
5-beat burst. The operation is parked in its QP's pending list. Later
operations for the same QP, from either pipeline, are appended to that list
in arrival order, also while the list replays after the fill, so the order
per QP and per pipeline holds. The lists share a pool of 256 entries.

A packet is accepted or dropped once, at its HEAD. A HEAD that needs a
pending entry reserves a second one for its TAIL. A HEAD (or FULL) that
finds the pool or the miss entries full is dropped and counted, and it is
sent to placement as a drop so that its cells are freed. Its TAIL is
recognized by the packet's first cell and discarded. A TAIL whose HEAD was
accepted is never dropped, and it commits only with its HEAD's verdict,
which RSP keeps in ``head_accepted``. Client operations wait instead of
being dropped.

A fill whose read gets an error response still completes. The fill engine
keeps an error flag per miss entry and gives the fill buffer to the
pipelines as zeros, so the slot is written with a line whose CFG ``state``
is RESET, and the victim engine marks the slot failed when pipeline B takes
the fill. The pending list then replays as usual, and each replayed
operation is counted in CACHE_DROP_MISS. The execute units see a QP in
RESET and answer every kind of operation the way they already do for one
(packets dropped, doorbells ignored, timer entries and receive WQE entries
freed), so no unit needs a case of its own. A MODIFY whose CFG read fails
ends the same way, with only the CFG copies zeroed. The failed bit of a
slot keeps it out of every victim search and suppresses its write-back.
The miss unit drops a received packet at HEAD when it misses in a set whose
four slots are failed, so a set that cannot take a line holds no pending
entries. It
is cleared by DESTROY, which gives the slot up, or by a MODIFY, which on a
failed slot reads the whole line and writes every bank. A MODIFY reads the
whole line in the same way when the cached CFG ``state`` is RESET, because
software writes the whole line again before it moves a QP out of RESET. The
cache keeps one bit per slot for this, written from the CFG ``state`` of
every CFG write of pipeline A. The miss unit
reports each failed read with its QPN to ``gdr_regs``, which keeps
CTX_ERR_QPN and CTX_ERR_STATUS and raises the vector of CTX_ERR_VECTOR
through the MSI table of ``gdr_completion``. That raise waits for no
completion entry and takes the table's turns that no due CQ event uses.

Pinning and victims
-------------------

A slot is pinned from a packet's HEAD until its TAIL has left pipeline A,
while any other operation for it is in either pipeline or in a pending
list, while the scheduler holds WQEs, a turn or a doorbell for its QP or
has the QP in its ready set, and while its fill or write-back runs. A failed line is never a victim either. The victim is the least recently used way that is not
pinned. A dirty victim writes back RSP, REQ and REC (four beats) before the
slot is refilled.

When every way of a set is pinned, the miss waits in its pending list. Pins
held by packets, operations, fills and write-backs end without needing a
new slot. A ready-set pin can last as long as the QP has work, so the cache
then names one ready QP of that set on ``ctx_sched_evict_req``. The
scheduler drops that QP from the ready set after its current packet and
releases its pin. The waiting miss is retried as soon as the pin is
released, and it takes the way. The QP returns to the ready set when a later
write of its REQ or a doorbell makes it ready again.
About 32 cycles after the flush, the ready set issues a refetch poke for the
QP, so that a live QP fetches its WQEs again wherever the cache puts it.
Its wake event waits until the miss that displaced it has taken the way,
then misses and refills like any other event.

A live QP that has no packet in flight when it is named keeps its turns
until it starts one, stops wanting turns, or 4,096 cycles pass, and it is dropped
after that packet. Its next turn is read ahead of the round robin, so the
waiting miss does not also wait for the other ready QPs. A QP refilled a moment earlier is still fetching its
WQEs, and if it were dropped at once, five busy QPs of one set could take
turns at the four ways without any of them sending. The cache names one QP
at a time. After a request it names no other until the scheduler has
released the slot it asked for, or until 256 retry periods (8,192 cycles)
have passed, so one waiting miss costs one QP its way. A miss is therefore
served in bounded time. This closes the case of four busy senders locking a
fifth QP out of their set, which the second design review raised (DR-17 in
*Geldrop-RDMA Design Review*).

A stopped QP (as defined under `Transmit path`_) is handled differently,
because a DESTROY releases its slot through the same request. Its REQ can
still want turns, as that of a QP moved to RESET does, but it will send
nothing more, so it is flushed as soon as no packet of it is in flight. Its
refetch pokes are held while the eviction runs, and no poke follows the
flush. The slot then stays blocked until it changes hands or a write-back or
doorbell of the QP arrives. Nothing of the ready set therefore reaches the
cache for the QP after its DESTROY, and the line you write again for reuse
is read at the QP's first doorbell.

QP commands
-----------

Commands look up their QP in pipeline A only. LOAD takes a miss entry like
a lookup and is done at once when the line is cached or already being
filled. MODIFY holds later events of the QP while it reads bytes 0 to 63
again, writes pipeline A's CFG copy itself and pipeline B's copy through an
internal operation, so each pipeline switches between the operations before
and after the command. The miss entry issues B's copy after A's, and the
command is done when pipeline B writes its copy, so both pipelines use the
new CFG by then. A failed read is reported at that write as well. DESTROY
first releases the line's pool entries unless the QP is live (see below).
It then waits for the slot's pins to drain (asking the scheduler to release
a ready-set pin), writes RSP and REQ
back only when the slot is dirty, and clears the tag. Until the tag is
cleared, an operation of the QP whose lookup hits the slot passes the
DESTROY and executes on the cached line. Turns, confirms and received
packets therefore pin the slot like any other operation, and the DESTROY
waits for them without holding them, because the ready-set pin ends only
after the QP's turn in flight has executed and an open packet ends only at
its TAIL. No QP command ever waits for an operation held in its own pending
list. Operations that look up the QP after the tag is cleared wait in the
DESTROY's list and refill the line once it has been written back. Every executed operation
marks its slot dirty, the releases included, so a destroyed line that gave
up pool entries is always written back. A clean line equals its copy in host memory, so skipping its
write-back changes nothing that software can see. While the QP has a packet
between HEAD and TAIL or a fill in progress, MODIFY and DESTROY are retried
every 16 cycles. The execute units see no command itself, only the
operations below that carry its effect.

A MODIFY or DESTROY whose lookup misses is not done at once, because the
line in host memory may still name pool entries. ``gdr_ctx_cmd`` issues a
LOAD for the QP and, once it is done, goes on as follows. A DESTROY is
looked up again and runs as on a cached line. A MODIFY needs no second
read, since the fill has already brought the new CFG, so the sequencer
issues a ``PA_RELEASE`` into pipeline A and a ``PB_RELEASE`` into pipeline
B through its command ports. The two releases are looked up like client
operations and wait behind a fill or replay of the QP in its pending list.
The command is done once both have passed their execute stage, whether
they were handed to the owners or kept. A LOAD that finds the line cached,
failed or already being read sends the command back to its lookup, and a
command that misses again loads again. If the LOAD's fill fails, a MODIFY
ends with the error at once, and a DESTROY removes the failed line and ends
with the error. A miss in a set whose four ways are failed ends at once
without a LOAD, because no way could take the line and the sequencer would
hold every later command, including the ones that free the set.

Pool release
------------

The pools of the responder and the requester are owned by the units at the
two execute stages, and their handles live in RSP and REQ. A command
returns them through those owners, in order with the QP's other operations,
so no owner needs a side path into the cache.

For DESTROY the miss entry issues two internal operations before it asks
the victim engine for the slot, ``ACT_RELEASE`` into each pipeline with the
slot it already holds. A release whose line has CFG ``state`` READY and a
clear error bit on its own side is not handed to the owners. The execute
stage writes the line back unchanged and marks nothing dirty, so a live QP
keeps its bitmaps and the marks in them, as on an eviction. The releases of
the cache, internal or from the command sequencer, carry the keep mark
``CTX_AUX_KEEP_LIVE`` in ``aux``, and the cache decides the keep from the
operation's kind and mark at the execute stage, so a release that was
parked and replayed is kept in the same way. The ``PB_RELEASE`` that the
sequence tracker sends after a MODIFY to RESET carries no mark and is
always handed to ``gdr_retx``. The issue slot gives the operation the kind
``PA_RELEASE`` or ``PB_RELEASE``. Both run through the pipelines like a
replay, reach the execute stage with the line's newest RSP or REQ by
forwarding, and write the line back. The victim request is held for one
cycle after the last release issues, while the release sits in stage 1
where no pin covers the slot yet. From stage 2 on the pins hold the
eviction until the release has written the line and marked it dirty.

.. list-table:: Release at the execute stages
   :header-rows: 1
   :widths: 24 76

   * - Owner
     - Action on ``PA_RELEASE`` or ``PB_RELEASE``
   * - ``gdr_rsp_track``
     - Returns the QP's out-of-order bitmap to the free list and every
       message-end record of its row, as for a QP that leaves READY, and
       clears ``bitmap_valid``
   * - ``gdr_recv_exec``
     - Frees every loaded receive WQE entry and sets ``rq_prefetch`` back to
       ``rq_consumer``, as in RESET. A QP in error flushes its posted WQEs
       as usual instead. No fetch starts.
   * - ``gdr_rsp_rdat``
     - Queues a flush of the QP, which frees its held and running READ and
       atomic entries
   * - ``gdr_recv_park``
     - Replays the QP's packet lane, as for a QP that leaves READY, and the
       lane is free once its packets have run again
   * - ``gdr_retx_exec``
     - Returns the requester bitmap and clears ``bitmap_valid`` in REQ

A release of a QP in error can flush posted WQEs and write completion runs,
and it therefore waits for execute-stage room like a client operation. The miss entry
requests its ``ACT_RELEASE`` into pipeline A only while
``rspseq_ctx_exec_ready`` is high, and into pipeline B only while
``retx_ctx_run_ready`` is high, as for a ``PB_RELEASE`` client operation.
A MODIFY's CFG reload (``ACT_FILL_CFG``) waits for
``rspseq_ctx_exec_ready`` in the same way, because a new state out of READY
queues a flush in ``gdr_rsp_rdat`` and ``gdr_recv_queue``. The mask is
applied per entry, so fills and write-back reads of other entries are not
held behind a waiting release. Whole-line fills and write-back reads reach
no execute unit and issue without a ready.

A MODIFY whose new CFG is not READY already makes ``gdr_recv_queue`` issue
a ``PA_RWQE`` with the flush flag (`Receive path`_). On a QP in RESET that
operation releases the responder's pools as above, and the sequence tracker
sends ``PB_RELEASE`` for the QP through its error-event queue, so pipeline B
returns the requester bitmap without waiting for a packet or timer expiry of
the QP. A receive WQE read that was in flight when its window was given
back returns stale, because a WQE is stored only inside the fetched window
``rq_consumer`` to ``rq_prefetch``.

Receive path
============

The parser writes each frame's beats, from the one holding the first
payload byte, into receive cells as they arrive, and publishes its progress
every cycle so placement never reads a cell before it is written. It checks
at the header verdict that the buffer has enough free cells for the whole
packet, so it never runs out in mid-frame. It keeps two allocated cells
ahead, the next one to write and the one it links to, and counts the
second as free in that check. A packet of four beats or more
gives a HEAD event once its first two beats are checked and a TAIL event
when its CRC and MAC status are known. A shorter packet gives one FULL
event. At one header every two cycles this keeps the parser's share of a
pipeline at one event every two cycles. HEAD of one packet never passes the
TAIL of the packet before it.

The memory-protection receive check adds the region check of ``rkey`` to
each event in a fixed pipeline. The cache sends request opcodes to pipeline
A and everything else to pipeline B, keeping stream order per pipeline.

In pipeline A, ``gdr_rsp_seq`` classifies the PSN, checks the QP state, the
length rules and the region result, and hands an accepted packet to
placement with the next placement ticket. Placement writes the payload as
the cells arrive, before the CRC is known. The TAIL commits the packet:
with a good CRC and no MAC error the PSN is marked or ``epsn`` advances, and
the ACK generator and the completion writer are told. With a bad CRC the
bytes already written are overwritten when the packet is retransmitted.

A request is refused only at ``epsn``. A request ahead of ``epsn`` that
fails the QP rights, length, region or receive-length check is dropped in
the execute stage like one that finds no bitmap: it borrows nothing, marks
nothing, gets no placement ticket and leaves the error bit clear. The
requester sends it again for the hole, and it is refused when it arrives at
``epsn``, after every request before it has been placed. The refusal holds
no bitmap, record or lane meanwhile, so no pooled resource waits for the
refused packet's retry. A failed translation still comes from placement
after the execute stage and moves the QP to error at once, whatever the
packet's position, which is a known issue of *Geldrop-RDMA Interface
Specification* (Known issues).

A message end that needs a completion (the last packet of a SEND or of a
WRITE with immediate) completes at once when it arrives at ``epsn``. One
that arrives ahead of ``epsn`` takes a message-end record from a pool of
256, at HEAD, and fills it with its completion fields when it marks at
TAIL. The record is tied to the QP's bitmap, which has eight slots for
them, each holding the PSN position and the record number, so the per-QP
limit of eight needs no count. The slots of a bitmap are read with it in
the execute stage and written back one stage later. A record is taken only
while two are free. A message end at ``epsn`` needs no record, so it is
never refused for records that packets behind it hold.

A refusal must be decided before the execute stage writes RSP, because a
refused HEAD must leave no ``head_accepted`` and a refused SEND end no
``rq_end_held``. The record unit therefore keeps a count of the slots of
every bitmap in flops and shows the execute stage, for the QP's bitmap,
whether a slot and a record would be left. The view counts the operation
one stage ahead as having taken a record whenever it may, so the Mark stage
never finds less than the execute stage saw. A SEND end, or a message end
that would borrow a bitmap, that sees no room is refused in the execute
stage with a selective NAK. Neither can take the true ``epsn`` without a
record while RSP shows a stale one (below), which only a WRITE with
immediate on a bitmap with marks before it does. A WRITE with
immediate on a bitmap the QP already holds is the one case left to the Mark
stage, because only the bitmap shows whether every PSN before it is marked.
When it is refused there, ``head_accepted`` stays set until its TAIL, and
the slots remember the refusal so that the TAIL commits nothing and stays
silent.

When a marked run is found after a mark, the follow-up operation that
moves ``epsn`` passes the whole run and every held WRITE with immediate in
it. It stops just after the first held SEND end, because the receive queue
completes one WQE per ``PA_ADVANCE``, so each slot notes whether it holds a
SEND. The advance's Mark stage clears the passed slots. The stage after it
orders the passed records by their distance from the old ``epsn`` and
queues them, as one entry, in the completion order queue of 32 entries.
Every responder completion waits in that queue, the completion of an
in-order message end too, so completions leave in PSN order. The queue
adds two cycles to every responder completion, which leaves at most five
cycles after its operation's execute stage when nothing waits ahead. The queue
sends one completion a cycle, reading one record a cycle for the entry at
its head, and the record goes back to the pool in the cycle of its read. A
new owner writes a record one cycle after that at the earliest, when the
read has already taken the old word. Records also go back to the pool when
the TAIL fails its CRC or MAC check, and all at once when the QP gives its
bitmap back on an error. The execute stage counts the queue in its ready
budget like its other queues. The walker of flushed receive WQEs waits
while the queue holds anything, so the flushed entries of a QP stay behind
its earlier completions.

While an advance is on its way, RSP shows a stale ``epsn``, and a message
end at the true ``epsn`` is classed as ahead of it. The Mark stage sees
that every PSN from the stale ``epsn`` up to the message end is marked.
Such a WRITE with immediate takes no record, so it is never refused for
the records of the QP, and its mark passes the held records before it.
Their completions and its own join the queue as one entry, in PSN order.
The advance that follows finds those slots empty and only moves ``epsn``.
A held SEND end before it stops this, because its receive WQE completes
only at an advance. Out-of-order READ requests and atomics are held by
the READ and atomic responder until ``epsn`` passes them.

Receive queue
-------------

``gdr_recv_queue`` holds the fetched receive WQEs of every QP in one buffer
of 64 entries, each the WQE's ``addr``, ``len`` and ``lkey``. A QP holds at
most four, the WQEs from ``rq_consumer`` up to ``rq_prefetch``. WQE index
``i`` sits in RSP slot ``i mod 4``, which keeps its buffer entry in
``rq_handles`` and a valid bit in ``rq_loaded``, so a SEND finds its WQE
from its ``ssn`` without a search. Entries stay taken while the QP is
evicted, because the slots travel with RSP. The buffer sends the ``len`` of
every stored WQE to the execute stage of pipeline A, which keeps a copy per
entry in flops and checks the end of each SEND packet against it there. The
copy is written two cycles after the read returns, well before the
``PA_RWQE`` reaches the execute stage.

Every pipeline A operation of a READY QP not in error asks for the WQEs
that the limit of four and ``rq_producer`` allow, from ``rq_prefetch`` on.
A receive doorbell therefore starts up to four reads, and each completed
SEND message starts one more. The request goes into a fetch queue of 32
only while the queue has a place for it beside the one request already on
its way, and otherwise ``rq_prefetch`` stays and the QP's next operation
asks again. The fetch queue waits for free entries, which pipeline A
frees, so it is never part of pipeline A's execute ready. The buffer takes a free entry for each
read with a find-first over 64 free bits, issues one 64-byte read a cycle
on ``DMA_RWQE``, and returns each WQE as a ``PA_RWQE`` in read order. Its
execute stage fills the slot, or frees the entry when the QP has left
READY or the index is no longer within four of ``rq_consumer``. A read that
fails frees its entry at once, and its ``PA_RWQE`` moves a READY QP to error
with status DMA error, which the first flushed receive WQE carries, and
sends an access NAK carrying ``epsn``. The WQE is not fetched again because
the prefetch has moved past it.

Entries that idle QPs hold are taken back when a fetch needs them. The
buffer keeps the owner QPN of every taken entry and marks an entry used
when a SEND reads it. While the fetch at the head of the queue finds no
entry free, the buffer picks a stored entry that no SEND has read, in turn
from a rotating pointer, skips it if the head fetch's own QP owns it, and
sends its owner a ``PA_RWQE`` with the reclaim flag in ``aux``. It sends at
most one reclaim every 64 cycles, after flushes and WQE returns. The execute
stage of a READY QP not in error, with no HEAD waiting for its TAIL
(``head_accepted``), no lane (``park_valid``) and no held SEND end, gives
back every WQE after ``rq_consumer`` and sets ``rq_prefetch`` to
``rq_consumer`` plus one. A QP that holds only the WQE at ``rq_consumer``
gives that one back too. Any other QP ignores the reclaim, and no fetch
starts on it. A read still in flight for a WQE given back returns stale and
frees its entry. A SEND that later finds its WQE given back starts the read
again and is dropped with ``recv_wait`` set, like a SEND that finds no lane,
and the sequence NAK when the WQE is stored makes the requester go back.
A reclaim that meets a SEND of the same QP between the pick and the execute
stage can take a WQE that the SEND's first packets used. The later packets
then take this same path, and the refetched WQE is the same one.

A SEND whose WQE read is in flight but not yet returned is parked in
``gdr_recv_park`` rather than dropped, so pipeline A never stalls on host
memory. The unit has 8 lanes of 32 entries in one 256-entry RAM behind
``gdr_ram_1r1w``. Each entry holds the packet event with its region check,
not its payload, whose cells stay in the receive buffer. The execute stage
takes the lowest free lane, records it in RSP (``park_valid``,
``park_lane``) and writes the event into it. Every later ``PA_RX`` of that
QP finds ``park_valid`` and is appended to the lane, untouched, so order per
QP holds. A HEAD is appended only while two places are left, which keeps one
for its TAIL. Other operations of the QP (doorbells, WQE returns, advances,
ACK flushes, errors) run as usual.

A ``PA_RWQE`` that stores a WQE of the QP, or any operation that leaves the
QP out of READY or in error, releases the lane. Its events are read out one
a cycle, tagged with the lane and their entry number in ``aux``, and issued
again into pipeline A through the follow-up port of ``gdr_rsp_seq``, which
they share with ``PA_ADVANCE`` by turns. A replayed event runs only if it is
the oldest of its lane, so it is handled exactly as a new arrival. If it is
a SEND that still misses its WQE, the lane rewinds its read pointer to that
event and waits for the next release. Events that were already read out
behind it reach the execute stage later and are ignored, because they are no
longer the oldest. The entry of a handled event is freed, and the last one
clears ``park_valid`` and gives the lane back.

Only a SEND whose WQE read has been issued waits, so a release always comes.
A SEND at ``epsn`` qualifies unless its QP's WQEs were reclaimed or its
fetch found the fetch queue without a place, since the consumer index then
equals its WQE index and every operation fetches up to four WQEs past it. With all
lanes held, the SEND is dropped without an answer and sets ``recv_wait``,
and the next ``PA_RWQE`` that fills a slot of the QP clears it and sends a
sequence NAK.

A SEND packet is accepted when its WQE is loaded and its ``offset`` plus
payload fits the WQE's ``len``, whose copy the buffer keeps in flops for the
execute stage. The stage reads the rest of the WQE, and one cycle later the
placement request gets ``addr`` plus ``offset`` as its address, the WQE's
``lkey`` and the local-write right for its translation. The end of a SEND
message follows the rules of the end of a WRITE with immediate: at
``epsn`` it commits and its completion is queued behind its payload's
ticket, ahead of ``epsn`` it takes a message-end record. The WQE is
completed in the same execute stage that moves ``epsn`` past the message
end: ``rq_consumer`` and ``expected_ssn`` advance and the entry is freed. At
``epsn`` this is the commit of the last packet itself. For a message end
ahead of ``epsn``, RSP keeps its PSN per slot (``rq_end_psn``,
``rq_end_held``), and the ``PA_ADVANCE`` that moves ``epsn`` past it
completes the WQE at ``rq_consumer``. No operation goes back through
pipeline A for a completion, so completions never wait for pipeline A
slots, and the next WQE read starts as soon as the message commits.

When an operation leaves the QP in error (CFG ``state`` ERROR or the RSP
error bit), every posted WQE from ``rq_consumer`` up to ``rq_producer`` is
queued as one flush, the slots are freed and ``rq_consumer`` and
``rq_prefetch`` jump to ``rq_producer``. A receive doorbell on a QP in error
flushes the new WQEs the same way. A MODIFY that moves a cached QP out of
READY makes ``gdr_recv_queue`` issue a ``PA_RWQE`` with the flush flag in
``aux`` for the QP, so a QP moved to ERROR flushes at once even when no
packet or doorbell of it follows. The four-place queue of these flushes
drains only through a pipeline A client port, and each MODIFY pushes at most
one flush before it is done, so ``gdr_ctx_cmd`` takes a command only while
``rq_ctx_flush_room`` shows a free place. A walker writes one flushed entry a
cycle, in index order, in the cycles when no other responder completion is
queued, so the entries of a QP stay behind its earlier completions. The
first entry has status remote invalid request when a SEND at
``rq_consumer`` overran its buffer.

Responder bitmaps
-----------------

A QP borrows a 256-bit bitmap from a pool of 256 when it accepts its first
packet ahead of ``epsn``, and keeps the handle in RSP (``bitmap_valid``,
``bitmap``). Bit ``i`` stands for the PSN whose bits 7:0 are ``i``, so the
bitmap never shifts. The bitmaps sit in one 256 x 256-bit RAM behind
``gdr_ram_1r1w``, indexed by handle. Handles are handed out from a counter
after reset and from a free list after that, so the pool needs no sweep,
and a borrowed bitmap starts empty without being read.

The execute stage cannot read the bitmap inside its one-cycle loop, so
``gdr_rsp_seq`` splits the work into stages after execute:

.. list-table:: Stages after the execute stage
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - Execute
     - Classify against ``epsn`` as it stands in RSP, borrow a handle,
       start the bitmap read, decide the NAKs that need no bitmap
   * - Mark
     - Take the newest bitmap (RAM data, or the write of the cycle before
       when it hit the same handle). Find duplicates ahead of ``epsn``, mark
       a committed PSN, clear the PSNs a ``PA_ADVANCE`` passed, write the
       bitmap back. Hand out the placement ticket and push the placement and
       completion requests.
   * - Find
     - Find the first unmarked PSN at or after ``epsn``, which is the true
       ``epsn``. Queue a ``PA_ADVANCE`` when the PSN at ``epsn`` is marked
       or the bitmap is empty, and mark the run edges for the SACK search.
   * - Range 1 to 4
     - One find-first over the run starts and one over the run ends per
       stage, each a two-level search over 16 groups of 16 bits. The last
       stage fills ``cum_psn``, the ranges and ``sack_count`` and pushes the
       ACK request.

Once a QP holds a bitmap, the execute stage never moves its ``epsn``. Every
accepted packet of the QP, in order or not, is marked at its commit and
answered at once. ``epsn`` moves only by ``PA_ADVANCE``, which the Find
stage queues with the true ``epsn`` as its target and which enters pipeline
A through client port 4. It is executed like any other operation of the
QP, so later packets see the new ``epsn`` through the cache's forwarding.
Its Mark stage clears the passed PSNs, and its Find stage queues another
``PA_ADVANCE`` when a packet marked meanwhile continues the run. An advance
whose target is not after ``epsn`` or whose handle is no longer the QP's is
ignored, so a stale or repeated one does no harm.

While a ``PA_ADVANCE`` is on its way, RSP holds a stale ``epsn`` that is
marked. A copy of that PSN is then classified as in order but found
marked at the Mark stage, and a new packet at the true ``epsn`` is taken
as out of order and passed by the next advance. ACKs never show the stale
value, because every ACK of a QP that holds a bitmap takes ``cum_psn``
from the Find stage. The NAK of an error that gives the bitmap back takes
it there too, and when the PSN it names lies inside the marked run, or is
a failed translation behind the stale ``epsn``, ``cum_psn`` stops just
below that PSN.

A duplicate found in the bitmap gets a drop request instead of a placement
request and an ACK from the Mark stage. Its TAIL finds its PSN marked too
and stays silent, which needs no state because no other packet of the QP
can come between a HEAD and its TAIL.

The bitmap goes back to the pool by a ``PA_ADVANCE`` with its release bit,
queued by an operation whose Mark stage left the bitmap empty. Because
packets may be marked between that snapshot and the advance, a flag per
handle records any mark executed after the last empty snapshot, and the
advance releases only when the flag is clear and no HEAD waits for its
TAIL. A QP that leaves READY or moves to error returns its bitmap at once
and clears ``head_accepted``, because the TAIL of its open packet can no
longer commit. A QP therefore never holds an accepted HEAD without its
bitmap.

The ``PA_ADVANCE`` queue has eight entries, and pipeline A never waits on
it. A follow-up that finds it full is owed to its handle in a 256-bit
vector. A find-first over the vector then sends a probe, a ``PA_ADVANCE``
that only makes the QP look at its bitmap again, so the follow-up is asked
for anew from the newest state. One probe is out at a time, and while it
is out the queue keeps one place for the follow-up it asks for, so probes
never crowd out the follow-ups they stand for. The Mark stage shows every ``epsn`` move (QPN and new ``epsn``)
on ``track_epsn``, for units that release held work in PSN order.

Placement hands out tickets in pipeline A order and publishes
``place_done_ticket``, below which every ticket has all its write
responses. Completions, the reads of READ responses and atomic reads wait
for the tickets handed out before the operation that releases them.

A commit becomes visible only once the translations of the packet are
known. Placement publishes ``place_known_ticket``, below which every ticket
has its translations, one cycle after the join of its last result, and
reports each ticketed packet whose translation failed with its ticket, QPN
and status. A result that finds the result queue empty is joined in the
cycle it arrives. Every ACK request carries the ticket count of its Mark stage as
its bound and waits at the head of the ACK queue until
``place_known_ticket`` reaches it, and every completion waits in the same
way for its own ticket. ``epsn`` in RSP still moves in the execute stage,
but no ACK, NAK or completion that shows the commit leaves before the
translations are known. On a translation hit this adds 3 cycles to an
in-order WRITE's ACK (U12 below).

On a failure, ``gdr_rsp_seq`` finds the PSN of the ticket in a table of the
last 64 tickets, which covers every ticket between the Mark stage and the
join, and lists the QP in one of 64 entries. It sends a ``PA_ERROR``
through the follow-up port that names the PSN, and its access NAK carries
that PSN with a ``cum_psn`` below it. While the entry is listed, an ACK or
NAK of the QP whose bound lies past the failed ticket is dropped, and such
a completion leaves with the failure's status and a byte count of 0. The
``PA_ERROR``'s own entries in the ACK queue and the completion queue end
the listing when both have reached the head, which is never before every
ticket handed out ahead of the ``PA_ERROR`` is known, so a QP in error has
no failure left to report. Each queue compares its head with the list one
cycle before it uses the result, so a new head waits one cycle while any
entry is listed, and an entry taken in that cycle is compared as it is
taken. A later failure of a listed QP changes nothing. Placement reports
every failed translation of a ticketed packet at the join, and none raises
a QP error when its packet retires.

The list must have an entry for every failure that can still be reported.
Holding the commit while it is full would deadlock, because an entry ends
only when the markers of its ``PA_ERROR`` pass the ACK and completion
queues, and those wait for every earlier ticket. The execute stage
therefore hands out a ticket only while the listed entries, the tickets not
yet known, a failure on its way and the two tickets that may be taken
before the HEAD's own add up to at most 62 (the 64 entries less
``FAIL_SLACK``). The sum is registered, so the HEAD sees the value of the
cycle before. A WRITE or SEND HEAD that finds no room is refused at step 8
of the checks at HEAD in the interface specification, with a selective NAK
naming its PSN and counted in RX_DROP_RESOURCE, and the requester sends it
again. Because the queues between the Mark stage and the join hold fewer
than 62 tickets, the rule refuses packets only while many failures are
listed. The list counts its entries in ``fail_count_q``. The bound checker
asserts that the tickets not yet known and the listed entries never exceed
64, and that every reported failure finds its QP listed or an entry free.

Transmit path
=============

A send doorbell carries the new producer index, and an inline doorbell the
whole WQE. Only a WQE with ``inline_data`` goes into the WQE buffer from the
doorbell. A ``DB_SQ_INLINE`` record without it only moves the producer to
the WQE's index plus 1, and the WQE is fetched as for ``DB_SQ``. The
scheduler issues ``PB_SQ_DB``, fetches the WQEs it lacks in
bursts into a shared WQE buffer, and keeps a ready set over cache slots,
served round robin one packet per turn with a two-level find-first. A QP is
ready when it has a WQE or retransmission to send, its window is open, it
holds a timer entry, and it is not in error. Each ``PB_SEND`` assigns the
PSN, advances the WQE progress, writes the message-start ring and arms the
timeout. WRITE, SEND, READ and atomic WQEs are sent, WRITE and SEND with or
without immediate (`READ and atomic requests`_). A turn that reaches a WQE
with any other opcode reports a local access error. The error goes round
pipeline A, and the ``PB_ERROR`` that comes back sets the
REQ error bit and starts the error flush, so the QP can take a few more
refused turns meanwhile. A send doorbell of a QP in error still moves
``sq_producer``, and the retransmission unit, which sees the same
``PB_SQ_DB``, queues a completion run that flushes exactly the WQEs it
adds. The job of a ``PB_SEND`` goes to the transmit
side, which translates the local address, reads
the payload into transmit cells (or copies an inline payload) and retires
the job's record when the whole payload is in the buffer. Records retire in
the order they were written.

The transmit side keeps the packets of each QP in the order their jobs were
made. A job is made when the execute stage of pipeline B assigns a PSN (a
new packet) or executes a missing range that no lookup asked for, when
``gdr_retx`` queues a retransmission job, or when it queues a lookup of an
open READ or atomic in the request table. ``gdr_retx`` announces both with
``retx_sched_push_valid`` and sets ``retx_sched_push_hold`` for a lookup.
``gdr_sched_tx_order`` numbers the jobs as they are made and keeps the QP
and number of every job that has not yet reached the transmit front. Four
rules keep the order:

* A lookup holds a place under its number until the ranges it asks for
  have been made. An open place holds every later job of its QP at the next
  two points.
* Retransmissions and ranges enter the WQE read older first.
* At the transmit front, a job whose WQE was read again goes first when it
  is older than every new packet still on its way, or when the new packet
  at the head waits. A new packet waits while an older retransmission,
  range or place of its QP is on its way.
* Descriptors are released to the framer in the order their records
  retired, through one 16-entry release queue. A retransmission waits there
  for its confirm verdict, and the descriptors retired after it wait
  behind it.

A request without payload, or one whose payload arrives early, therefore
never passes an earlier packet of its QP, and no first copy waits in the
transmit path while a later packet of its QP leaves. The cost is that a new
packet held behind a retransmission of its QP holds the new-packet queue for
the time of a WQE read, and a retransmission at the head of the release
queue holds every descriptor behind it for the time of its confirm. Because
the release queue can hold new descriptors behind a confirm, a confirm must
always reach pipeline B, so the room of the transmit front holds back only
the scheduler's ``PB_SEND`` and ``PB_RETX`` turns and never the execute
stage.

A READ or atomic PSN that a retransmission finds open is sent again by its
missing ranges, which the request table makes after a lookup. The lookup
is queued at the point of ``gdr_retx`` where a job for the same PSN would
be queued, so a go-back round numbers its jobs and lookups in PSN order.
The request table walks lookups in the order it takes them, and a walk
deferred for a full range queue holds back every later walk
(`Missing ranges`_), so the ranges also reach the range queue in PSN order.
``gdr_sched_tx_order`` opens a place for the lookup in a table of 128
(``HOLD_DEPTH``) and drives the number the push takes on
``sched_retx_push_seq``. The lookup carries that number into every range it
asks for (``hold`` in ``ort_range_t``). A range with ``hold.valid`` set
takes the number of its place when it executes in pipeline B and no new
one, so it goes to the WQE read and the framer ahead of every later job of
its QP. A range that a response asks for has ``hold.valid`` clear and takes
a new number when it executes.

While a place is open, the retransmission at the head of the job queue
waits at the WQE read if it belongs to the same QP and has a later number,
and so does the new packet at the head of the new-packet queue at the
transmit front. The range queue is never held, because a range that a place
waits for can queue behind a younger range of the same QP. A range carries
the old number of its place, so it can reach the re-read queue behind
younger jobs of other QPs. The front therefore takes a re-read job whenever
the new packet at the head waits, and a held new packet never holds back
the range it waits for. The request
table frees the place (``rdreq_sched_hold_done_valid`` with its number)
once every range that carries it has passed the execute stage, kept or
dropped, and it frees it at the end of a lookup that makes no range. A
withdrawn range therefore never keeps its QP waiting. A held retransmission
stops the whole job queue of ``gdr_retx`` for the time of the walk and the
range's trip through pipeline B. A place is held by a lookup on its way to
the request table (at most 32 queued and a few in the table's stages) or by
a table entry until its ranges have executed (64 entries), so the 128
places cannot all be taken.

Job numbers are 12 bits wide (``ORDER_SEQ_W``), and every compare treats a
number up to 2,047 ahead as later. A place must be freed before the
numbering has moved 2,048 past it. The checker of ``gdr_sched_tx_holds``
asserts this, and that every new place finds a free entry.

Every piece of the scheduler's state that is indexed by cache slot belongs
to the QP whose line the cache holds in that slot: the send-queue table entry
with its buffered WQEs and fetches in flight, the head WQE and the flags of
the ready set. The cache reports each slot it gives to a new line, one
cycle after the victim choice, on ``ctx_sched_slot`` with the new QPN. The
send-queue table flushes the slot ahead of every other event, frees each
buffered WQE entry of the old state once, moves the slot's generation so
that fetches still in flight are dropped when they land, and keeps the new
QPN as the slot's owner. The ready set clears the slot's flags in the same
cycle. An event that reaches the table for a QP that no longer owns the
slot (a doorbell or a landing that started before the line left) is
dropped, and an inline WQE it carries is freed. The report always comes
first, because the new line's operations can reach the scheduler only
after its fill. A flush asked for by ``ctx_sched_evict_req`` names the QP
it is for, so it never clears a later owner's state. Three pins keep the
cache from taking a slot while anything in flight names it: a turn is only
given to a slot that is already pinned, the pin then holds until the turn
is done, and a send doorbell pins its slot at its execute stage, while the
operation's own pin in the cache still holds. The execute stage checks
that every turn meets its QP in the slot it was issued for.

A QP is stopped when its CFG ``state`` is not READY or the ``error`` bit of
its REQ is set, and a stopped QP gives back the WQEs buffered for its slot.
The execute stage reports for every operation of pipeline B whether its QP
is stopped. A write-back that sets ``error`` also stops the QP, because the
operation that raised the error found the QP live. When a QP stops while
its slot holds WQEs or fetches, or when the table's answer to an operation
that found it live shows WQEs held after the stop, the ready set issues a
refetch poke for it that needs no room in the fetch queue or the WQE
buffer, since the buffer may be full of exactly those WQEs. The poke
executes behind every operation that came before the stop. Each ``PB_SQ_DB`` and ``PB_SEND`` of a stopped
QP frees the landed entries of its slot, moves the generation so that
fetches still in flight are dropped when they land, and leaves the slot
state invalid, so that no landing starts a fetch for the QP. A write-back
of a stopped QP asks for no other refetch poke. A send
doorbell of a QP in error still moves ``sq_producer``, and the completion
run flushes the WQEs it adds. The QP fetches again from its first doorbell
or turn that finds it READY without error, such as the doorbells you ring
after a MODIFY from RESET to READY. A DESTROY needs no give-back, because
the slot's hand-over flushes it.

A QP whose WQEs cannot be fetched because the fetch queue or the WQE buffer
is full is marked for a refetch poke, a ``PB_SQ_DB`` without a new producer
that decides the fetch again. A waiting poke is issued ahead of the round
robin on every other take while the fetch queue and the buffer have room,
so a steady stream of turns cannot hold it back until the ready set empties.

Turns wait in a queue of four between the ready set and pipeline B. While
the turn at its head is refused at its first offer, as a ``PB_SEND`` is
while the new-job queue has no place, the ready set reads the next turn
only once that queue is empty. A turn read then waits behind none, and its
rate grant is at most one place of the new-job queue old. A turn taken at
its first offer lets the queue fill again, so without that wait turns are
read back to back.

Retransmission jobs come from ``gdr_retx``. The hole cursor finds the WQE of
a PSN from the message-start ring, or from ``oldest_start`` and
``oldest_wqe`` kept in REQ when the start is more than a window back, and
takes the packet's offset as its index in the message times the MTU, so no
list is searched. A job carries the PSN, the WQE index, the offset in the
message and the MTU as a cap on the payload length. The scheduler reads
the WQE again and takes the opcode, ``ack_req``, the solicited flag and the
exact payload length from it. When a retransmission's payload is in the
buffer the scheduler issues ``PB_CONFIRM``, and ``gdr_retx`` keeps the
packet only if its PSN is at or after ``acked_psn``, before ``next_psn``,
not marked in the QP's bitmap, and the QP is not in error.

The verdict is read in pipeline B, but a kept packet can still wait behind
ACKs, responses and other retransmissions before the framer takes it. An ACK
processed in that time must still stop it. To cover the wait, ``gdr_retx``
broadcasts every forward move of ``acked_psn`` with its QP one cycle after
the execute stage (``retx_sched_acked_valid``, ``retx_sched_acked_qpn`` and
``retx_sched_acked_psn``), and in the same cycle the SACK ranges of the ACK
that reach into the window (``retx_sched_marks_valid`` and
``retx_sched_marks``), whether or not the QP holds a bitmap. The transmit
side compares each broadcast with the QP and PSN of every parked packet and
of every entry in the eight-entry queue to the framer, and flags the ones it
covers. Every verdict enters that queue in order, and a discarded or flagged
packet is withdrawn from the framer's port and its cells freed when it
reaches the head. The check adds no cycle to the inline send path.

The marks must be broadcast as well. A confirm can pass pipeline B one cycle
before the ACK that marks its PSN. At seed 1 of ``sack_random`` the framer
took such a packet four cycles after the ACK was processed, and it left 44
cycles later behind another frame, although the ACK had reached the receive
port more than 64 transmit-idle cycles earlier.

A packet is committed to the wire when the framer takes it. An ACK processed
in the execute stage in cycle ``t`` is broadcast in cycle ``t + 1``, when
the compare already holds the head of the queue back, so the last packet it
can miss is one taken in cycle ``t``. The table gives the stages from the
take to the first transmit beat on an idle port.

.. list-table:: Retransmission from the framer's take to the first beat
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - 0
     - The framer takes the descriptor from the queue
   * - 1 to 2
     - Header build, two stages. The payload read starts in cycle 1.
   * - 2
     - Frame start, header beat built
   * - 3 to 8
     - Payload beats built as their cells arrive, until the frame leads the
       output by six beats (``OUT_LEAD``) or its CRC is known
   * - 9
     - First beat offered on ``tx_axis_tvalid``

A descriptor is taken only when the header stage is free or the frame in it
starts, so every frame ahead of the taken packet has its header built. The
port is therefore busy again at most 7 cycles after the take, and the taken
packet adds at most its own 9. Frames already on the port or in the output queue are not
idle time, and a started frame never pauses, so at most 16 cycles with
``tx_axis_tvalid`` low pass between the take and the first beat. On the
version before the marks broadcast, seeds 1, 2, 3, 6 and 7 of
``sack_random`` gave 9 to 12 such cycles over 569 retransmissions, and 14
cycles from the confirm to the first beat on an idle port.

Rule RX-1 of the interface specification counts from the ACK's last beat on
the receive port, so the receive path is part of the bound. The table gives
the cycles from that beat to the broadcast when the ACK's QP is cached, no
request ahead of it waits for pipeline A and pipeline B's ready is high.

.. list-table:: ACK from the receive port to the broadcast
   :header-rows: 1
   :widths: 40 20 40

   * - Step
     - Cycles at most
     - Reason
   * - Parser, last beat to the event queue
     - 5
     - Input register and four stages, CRC checked in the last
   * - Events ahead in the parser's queue and memory protection
     - 16
     - The parser stops its input at three queued events, so at most 7
       wait there and 4 in memory protection, and the cache gives the parser
       at least three slots in four
   * - Memory protection stages and queue
     - 4
     - Three stages and the output queue
   * - Cache issue to the execute stage
     - 4
     - A hit (``CTX_ISSUE_TO_EXEC``)
   * - Execute stage to the broadcast
     - 1
     - Registered broadcast, compared in the same cycle

The receive side adds at most 30 cycles, and the framer's take adds at most
16 transmit-idle cycles, so 64 transmit-idle cycles cover the rule with a
margin. A cache miss on the ACK's QP adds the context fill, and a request
held at pipeline A holds the ACKs behind it on the receive port, because the
cache takes received events in order. Neither case is bounded by this
version.

READ and atomic requests
------------------------

A READ or atomic WQE is sent as request packets without payload, one PSN
each. ``gdr_sched_rd_req`` sizes them in the ``PB_SEND`` execute and
``gdr_sched_exec`` takes the entry that ``gdr_read_req`` offers, as it
takes a timer entry. A READ of up to 256 MTUs is one request. A longer READ
is sent as one request per 256 MTUs, and ``wqe_offset`` holds the start of
the next request within the WQE. Every request sets ``ack_req``. The
transmit side builds the READ or atomic extension from the WQE and the tag,
and writes the entry's local target (``laddr`` plus the request start,
``lkey`` and domain) before the request leaves.

A turn is refused, and the QP waits outside the ready set, in two cases:

* No entry is offered. The QP returns once the table offers one, and it is
  never moved to error for want of an entry.
* The head is an atomic and the atomic four back has no complete response.
  REQ keeps bits 7:0 of the PSNs of the last four atomics (``atomic_psn``
  and ``atomic_valid``). The window is closed while the oldest of them lies
  between ``oldest_psn`` and ``next_psn``. The QP returns with the first
  write of its REQ that shows the window open.

The window relies on ``oldest_psn`` staying at the oldest READ or atomic
whose response is incomplete. Because only bits 7:0 are kept, an atomic more
than 256 PSNs behind ``next_psn`` can look incomplete. That delays the next
atomic until ``oldest_psn`` moves on and never lets one leave early.

A missing range from ``gdr_read_req`` enters pipeline B as a ``PB_SEND``
marked as a re-request, with the range in the operation's receive-event
field, so that the request carries the QP's current peer fields and
``oldest_psn``. The execute stage changes nothing in REQ and drops the range
when the QP is not READY or is in error. ``gdr_sched_rereq`` queues the
range beside the retransmission jobs, the WQE is read again for ``raddr``,
``rkey`` and the atomic operands, and the request leaves as a new packet,
so it needs no confirm. A READ range carries ``raddr`` plus the request
start plus the range offset, the range length and the range offset in
``offset``. An atomic goes out unchanged. A range is issued only while the
queue of four has room for every range already in the pipeline.

A range can wait behind the WQE read for hundreds of cycles, and its
request can complete meanwhile, or a response that was only late can
arrive. After the WQE read, each job spends one cycle in a check stage of
``gdr_sched_rereq``. As a range enters the stage, the table reads the
entry's bitmap from a second copy of its bitmap RAM
(``sched_rdreq_check_valid``, tag and offset), and in the next cycle it
answers whether the range's first response has arrived
(``rdreq_sched_check_have``) and whether the request still waits for a
response (``sched_rdreq_open_tag``, ``rdreq_sched_open``). The range is
dropped when the entry has retired, is complete, failed or was killed, or
when its first response is there. A completed READ or atomic is never sent
again this way. A dropped range whose later responses are still missing
waits for the QP's timeout, which walks the bitmap again.

A retransmission job that re-reads a READ or atomic WQE is dropped at the
same point, never sent as a WRITE of the READ's local buffer. Such a PSN is
an open request, which the table resends by its missing ranges after a
lookup. A request sent without its tag and length would be refused by the
peer with a NAK for an invalid request. The hole expander of ``gdr_retx``
issues such jobs, because it does not probe the table.

Selective acknowledgment at the requester uses a pool of 256 bitmaps of 256
bits in one ``gdr_ram_1r1w`` indexed by handle. Bit ``i`` of a bitmap stands
for the PSN in flight whose bits 7:0 are ``i``. The execute stage never
reads a bitmap. From the ACK and REQ alone it decides, in compares of
24-bit PSNs, whether the ranges reach into the span from ``acked_psn`` to
``next_psn``, whether to borrow a handle from the pool, the new
``sack_end``, whether the bitmap goes back, and which PSNs a new round
covers. A QP that holds no bitmap takes the handle at the pool's head in the
execute cycle. The pool hands out handles 0 to 255 in order after reset and
then the returned ones from a FIFO, so no RAM sweep is needed, and a newly
borrowed bitmap is written without reading its old word.

A second ``gdr_ram_1r1w`` of the same shape holds, per handle, the resent
word. Its bit ``i`` is set when the PSN at ring position ``i`` has been sent
again for a selective NAK since the last timeout, go-back or end of an RNR
wait. Both RAMs share the read and write address and enable, so each
operation reads and writes the two words together. While the QP holds a
bitmap, the execute stage also writes it for a selective resend and for the
start of such a round.

REQ holds a smaller copy of these notes that does not depend on the pool.
``sel_notes`` has a bit for each of the 64 PSNs from ``acked_psn`` on, at
position PSN[5:0]. The execute stage tests the NAKed PSN's bit when the PSN
is less than 64 above the old ``acked_psn``, and sets it with the resend.
Because only PSNs in that span are ever set, the test needs no window mask.
When ``acked_psn`` moves, the positions it passes are cleared in the same
cycle. Position ``i`` is passed when ``i - acked_psn[5:0]`` (6 bits) is at
most the last PSN acknowledged minus the old ``acked_psn``, and all are
passed when that difference is 64 or more. These 64 compares depend on one
24-bit subtraction, as the range compares of the stage do. A round start,
the error state and a QP leaving READY clear the notes. The notes keep a QP
without a bitmap, or one that gives its bitmap back and borrows another in
the same round, from resending a PSN near ``acked_psn`` twice. Further up,
``sel_psn`` still drops only a repeat of the last selective resend when no
bitmap is held, because the line has no room for a note of every PSN of the
window.

The execute stage of ``gdr_retx`` is two modules in one cycle.
``gdr_retx_exec`` decodes the operation, probes the request table, runs the
completion walker and the error state, builds the next REQ and registers
the work for the stages after it. ``gdr_retx_recover`` holds the decisions
on received ACKs, NAKs, CNPs and responses, the RNR wait, the SACK ranges
and the bitmap borrow, the recovery rounds, the ``PB_RETX`` turn and the
timer expiry. It reads the decoded operation, REQ and CFG, the pool's free
flag, the expander's busy flag and the table's probe, and returns one
packed ``recover_t`` to ``gdr_retx_exec``. Both are combinational, and no
flop sits between them.

.. list-table:: Groups of ``recover_t``
   :header-rows: 1
   :widths: 26 74

   * - Group
     - Fields
   * - Received event
     - ``rx_cnp``, ``rx_resp``, ``rx_drop``, ``ack_ok``, ``ack_move``,
       ``cum_next``, ``acked_new``, ``resp_progress``, ``nak_error``,
       ``nak_status``
   * - RNR wait
     - ``rnr_passed``, ``rnr_error``, ``rnr_start``, ``rnr_waiting``,
       ``rnr_count_base``
   * - Marks and bitmap
     - ``marks_shown``, ``range_inside``, ``borrow``, ``held_after``,
       ``sack_end_next``, ``release_ack``
   * - Recovery rounds
     - ``round_active``, ``go_back_now``, ``sack_fallback``, ``ack_round``,
       ``round_end_live``, ``hole_round``, ``sel_job``, ``sel_queued``,
       ``sel_stale``
   * - Retransmission turn
     - ``retx_turn``, ``retx_job``, ``retx_psn``, ``cursor_after``,
       ``round_after``
   * - Timer expiry
     - ``timer_handle``, ``timer_own``, ``timer_free``, ``timer_reinsert``,
       ``timer_timeout``, ``timer_retry_err``, ``timer_rnr_end``

The return of a bitmap for a QP that leaves READY or enters error stays in
``gdr_retx_exec``, because it depends on the error state.

Three stages follow the execute stage:

#. The registered operation builds the span mask and the mask of each SACK
   range by rotating a thermometer code, and reads the bitmap.
#. The old word, or the word written in the previous cycle when the handle
   matches, is cut to the span, so bits of acknowledged PSNs are cleared
   before their ring positions are used again. The marks are merged and the
   word is written back. The same word decides whether a single job (a
   cursor step or a selective resend) or a lookup of an open request is
   dropped because its PSN is marked, and the confirm verdict. The resent
   word is cut to the same span, or cleared when the operation starts a
   timeout, go-back or RNR-end round. A selective resend reads its bit and
   sets it in the word written back. A bit already set drops the job or
   lookup as a mark does, and gives a selective resend queued behind holes
   a search of length 0. The bit is read by the same 256-to-1 select as the
   mark, so the stage keeps its depth.
#. For a round started by holes, the unmarked positions are rotated so that
   bit 0 is the first PSN of the round and cut to the round's length. The
   vector goes to a queue of 16 searches. A lookup that was kept goes to the
   lookup queue four cycles later, the time the locator takes to make a
   job, so jobs and lookups are announced in the order the execute stage
   made them.

The hole expander takes one search at a time and finds the first set bit of
16 groups of 16 bits, then the first bit inside that group, one hole a
cycle, keeping a flag per group beside the bits. Each hole goes to the
locator in a cycle that the bitmap stages leave free. A round started by
holes is therefore queued whole and its ``cursor`` and ``round_end`` both
move to ``sack_end`` in the execute stage. Only go-back rounds (sequence
NAK, pool-empty fallback, timeout) step the cursor one PSN per ``PB_RETX``
turn, and the bitmap stages drop the marked PSNs among them.

An idle round's ``round_end`` is trusted only while ``round_valid`` is set
and it lies inside the span from ``acked_psn`` to ``next_psn``. The flag is
clear on a zeroed line and set by the first ACK, so the zero ``round_end``
of a fresh QP whose first PSN lies just below the wrap never starts a hole
round at PSN 0 and leaves the holes below it to the timeout.

Every ``PB_RX`` event that is not a READ or atomic response (ACK, NAK, CNP,
or an event dropped as stale or for the QP state) holds one receive cell
chain. The execute stage sends it to placement as a drop at its HEAD or
FULL event, through a queue inside the execute stage's ready budget, on
its own drop port of placement. Placement takes turns between these drops
and the cache's drops. The request table frees the cells of responses.

The execute stage holds its ready low unless the job and completion-run
queues have room for every operation in the cache pipeline, the bitmap
stages and the locator, and the search queue has room for every operation
in the cache pipeline and the bitmap stages. These ready limits are 15 jobs
and 4 searches.

The scheduler holds at most four retransmission jobs while it reads their
WQEs, so in a long go-back round it takes about one job per WQE read. If
turns kept filling the job queue to the ready limit, pipeline B would then
issue one operation per job taken, and an ACK on its way in would wait behind
the WQE reads while the packets it covers were confirmed and sent. Turns and
holes therefore stop at a soft limit of 7 jobs (queued and in the stages), 8
below the ready limit. A ``PB_RETX`` turn that finds the job queue at the
soft limit is declined: it makes no job, the cursor stays and ``retx_active``
stays set, so a later turn takes the same PSN. The expander sends a hole only
below the same limit and keeps the rest of its search until then. Only
single jobs of received events can pass the soft limit, at most one per
operation, so the ready stays high through a go-back round and received
ACKs reach the execute stage without waiting for the scheduler.

Only a received ACK starts a hole round or queues a selective resend behind
one, and its ready kept a place in the search queue for it at issue, so the
execute stage always starts the round that the ACK asks for. Many QPs in
recovery at once can fill the search queue. Received events then wait at
issue until the expander has passed a search's holes to the locator, while
turns, confirms and timer expiries go on. A hole of an open READ or atomic
becomes a lookup, and the expander sends a hole only while no lookup is
queued or in the bitmap stages, so the lookup queue always takes it.

Every operation issued into pipeline B finds room, kept at issue, in each
queue of ``gdr_retx`` that its execute stage may write, and no such queue
drains only through operations that wait for its room.

.. list-table:: Queues of ``gdr_retx`` and ``gdr_timer_wheel``
   :header-rows: 1
   :widths: 18 30 28 24

   * - Queue
     - Written by
     - Drained by
     - Room kept by
   * - Job (32)
     - Selective resends of ``PB_RX``; ``PB_RETX`` turns and the hole
       expander below the soft limit
     - The scheduler, as transmit records free; the confirms that free them
       wait only for ``retx_ctx_client_ready``
     - ``retx_ctx_exec_ready`` (15); the soft limit (7) in the execute stage
       and the expander
   * - Search (16)
     - ``PB_RX`` only
     - The hole expander, into the job queue
     - ``retx_ctx_exec_ready`` (4)
   * - Completion run (32)
     - Every operation of the QP that crosses a message start, an error run,
       the flush run of a ``PB_SQ_DB``
     - The completion writer, one entry a cycle
     - Both readies (15)
   * - Timer request (32)
     - ``PB_TIMER``
     - The wheel's command register, which takes turns with the walk and
       never waits for pipeline B
     - Both readies (15)
   * - Error (32)
     - Own errors of ``PB_RX``, ``PB_TIMER`` and ``PB_RDREQ``, the first
       operation after a MODIFY to ERROR; scheduler errors below 14
     - Pipeline A, client 1
     - Both readies (15)
   * - Response, lookup, drop (32 each)
     - Responses and drops of ``PB_RX``; lookups of ``PB_RX``, ``PB_RETX``,
       ``PB_TIMER`` and the expander
     - The request table, placement's drop port
     - Both readies (15)
   * - Timer allocation (4)
     - The send execute stage, only while an entry is offered
     - The wheel's command register
     - The offer, made only below 4
   * - Expiry (8)
     - The wheel's walk, only with room
     - Pipeline B, client 1 (``PB_TIMER``)
     - The walk waits for room and commands go on meanwhile

``oldest_psn``, ``oldest_start`` and ``oldest_wqe`` are kept up to date by a
completion walker inside ``gdr_retx`` rather than by a search. Every
``PB_RX``, ``PB_RETX``, ``PB_CONFIRM``, ``PB_TIMER`` and ``PB_RDREQ`` operation
of the QP advances ``oldest_psn`` toward ``acked_psn`` by up to four PSNs, and
never past an open READ or atomic (`Acknowledgment of READ and atomic
requests`_). The walk
stops at the first message start it crosses, which completes the WQE
before it, so one operation issues at most one completion request.
``retx_active`` stays set while a walk is pending, so the scheduler keeps
giving the QP retransmission turns until the walk has caught up, and
``outstanding`` clears when the walker reaches ``next_psn``. Every request
carries the walker's ``oldest_psn``: a new packet the value of the operation
that sends it, and a retransmission job the value its execute stage leaves
in REQ. The ``oldest_psn`` sent in requests can therefore trail the
cumulative ACK by a few operations, and the window closes a little early. Both effects are stated in the interface
specification.

The framer serves ACK, NAK and CNP descriptors first, then READ and atomic
responses, then retransmissions, then new packets, without preempting a
frame. It builds every header from the peer fields that travel with the
descriptor and runs the CRC ahead of the output so back-to-back frames
leave without a gap.

RETX_PACKETS counts a descriptor of class ``TXC_RETX`` when the framer takes
it, which is when the frame is committed to the wire. A READ or atomic that
the outstanding-request table sends again (a missing range or a whole
request) carries that class too, although it leaves on the new-packet
channel, because it has no confirm.

Such a descriptor can wait behind the earlier packets of its QP for
thousands of cycles after the scheduler's range check, while another copy's
responses complete the request. The framer therefore asks the table by tag,
in the cycle it takes a ``TXC_RETX`` READ or atomic, whether the request is
still open (``framer_rdreq_open_tag``, ``rdreq_framer_open``, the same
answer as the range check's open check). A request that has completed,
failed or been killed, or that the acknowledged PSN has passed outside a
sweep and before its last response, is taken and discarded without a frame
and is not counted. A range whose first
response has arrived while its request is still incomplete is not checked
again there.

Send scheduler modules
----------------------

``gdr_send_sched`` connects the scheduler's stages and holds no logic of
its own beyond two ready gates. The table gives three of the stages and what
crosses each boundary.

.. list-table:: Send scheduler stages
   :header-rows: 1
   :widths: 24 38 38

   * - Module
     - Work
     - Interface
   * - ``gdr_sched_merge``
     - Takes send doorbells and writes an inline WQE to the buffer before
       its ``PB_SQ_DB`` is issued on the doorbell client port. Chooses the
       operation for pipeline B client 0 (confirm, missing range, turn) and
       the error event for ``gdr_retx`` (execute, fetch, fill), holding each
       choice until it is taken. Offers a send turn only with a place
       reserved in the new-job queue.
     - ``db_sched_sq`` in, ``intake_buf_*`` to the WQE buffer,
       ``fill_confirm``, ``rereq_op`` and ``ready_turn`` in,
       ``sched_ctx_op`` and ``sched_ctx_db`` out, ``exec_err``,
       ``fetch_err`` and ``fill_err`` in, ``sched_retx_err`` out.
       ``exec_err_full`` tells the execute stage's ready that the error
       queue keeps its reserve.
   * - ``gdr_sched_tx_confirm``
     - Parks a complete retransmission under one of eight confirm tags,
       issues its ``PB_CONFIRM``, takes the verdict, snoops the ACK and
       SACK broadcasts, and queues kept descriptors for the framer.
     - ``confirm_fill_room`` and ``fill_confirm_park`` with the descriptor
       from the fill, ``fill_confirm`` to the merge,
       ``retx_sched_confirm``, ``retx_sched_acked`` and
       ``retx_sched_marks`` in, ``sched_framer_retx`` out. A discarded or
       stale descriptor's chain goes back on ``confirm_fill_free``, and
       ``confirm_fill_free_hold`` keeps a failed record of the fill off
       the free queue in the same cycle.
   * - ``gdr_sched_ready_slots``
     - The next value of the ready set's slot flags for one group of 32
       slots, the group's ready and wanted bits, and the flags read at the
       write-back, direct, eviction, turn and pin slots.
     - Flags of the group in (``slot_flags_t``) and their next value out.
       Every slot index arrives as the one-hot of its bits 4:0
       (``slot_select_t``, shared by all 32 groups) and one hit bit per
       index from bits 9:5 (``slot_hit_t``). The flag registers stay in
       ``gdr_sched_ready`` and keep their names.

Transmit bandwidth and delay
----------------------------

At 46.9 payload bytes a cycle a 4 KB packet leaves every 87 cycles, so a
resource that each packet holds for ``H`` cycles needs room for ``H / 87``
packets. The table lists the resources between the doorbell and the
transmit stream, with the hold time of one 4 KB packet at the 400-cycle
memory, the rate its capacity allows (capacity times the bytes of one unit,
over the hold time) and the mean occupancy that ``make test``
(``throughput``) measured over its 16,000-cycle window. A payload at a
random byte offset spans two 4 KB pages, so it takes two translations and
two payload reads. In a sequential stream its second page is touched for
the first time, and its translation comes from the beat read ahead.

.. list-table:: Transmit resources at 4 KB MTU and 400-cycle memory
   :header-rows: 1
   :widths: 30 16 14 12 28

   * - Resource
     - Capacity
     - Hold (cycles)
     - Bound (bytes a cycle)
     - Mean occupancy
   * - WQE fetch reads
     - 8 reads of 8,192 bytes (two WQEs each in this test)
     - 405
     - 162
     - 2.65
   * - WQE buffer
     - 256 WQEs of 4,096 bytes
     - 405 and the wait for a turn
     - 2,589 at most
     - 231.6
   * - Pipeline B issue slot
     - one turn a cycle, one in four under a parser flood
     - 1
     - 1,024 at worst
     - 2.94 turns queued of 4
   * - New job queue
     - 32 jobs, the execute stage held from 20
     - wait for a record
     - none of its own
     - 20.7
   * - Transmit records
     - 16 packets
     - 880
     - 74
     - 15.99
   * - Translations in flight
     - 16 pieces, 8 packets (8 pieces before)
     - 416
     - 79 (39.4 before)
     - 15.97
   * - Page-table reads
     - 8, shared by three clients
     - 410
     - 80
     - not sampled
   * - Payload reads
     - 16 pieces, 8 packets
     - 470
     - 70
     - 13.40
   * - DMA read bursts
     - 64, shared by every client
     - 435
     - 301
     - 23.0
   * - Transmit cells
     - 512 of 1,024 (the responder keeps 512), 8 packets of 64
     - 530
     - 62
     - 480.8
   * - Descriptors to the framer
     - 4 packets
     - 66
     - 248
     - 0.01
   * - Framer and link
     - one frame, 66 beats for 4,096 payload bytes
     - 66
     - 62.1
     - 60.4 bytes a cycle

The hold times are the stated latencies of each stage at the 400-cycle
memory, without the wait for the stage behind it. The translation window
bound the rate. ``gdr_mpt_xlate`` answers each client in order, so a piece
behind a page-table read waits for it, and a window of eight pieces kept
only four packets in flight for about 416 cycles. That allows 39.4 bytes a
cycle, the figure the test measured on the version with eight. The window now holds 16
pieces, the order depth that the translation unit keeps for each client.
The records and the translations are then full in every cycle because the
stages behind them are, and the transmit cells (94% committed) and the
framer set the rate. The framer leaves about two idle cycles between
frames.

.. list-table:: Transmit cycles of engine 0 over the window, 4 KB MTU
   :header-rows: 1
   :widths: 60 20 20

   * - Cycle
     - Count
     - Share
   * - Payload beat
     - 15,296
     - 95.6%
   * - Header beat
     - 236
     - 1.5%
   * - Idle, the framer holds a frame
     - 421
     - 2.6%
   * - Idle, translations in flight at their limit
     - 23
     - 0.1%
   * - Idle, transmit records full
     - 24
     - 0.1%

At 1 KB MTU the same traffic gives 22.2 payload bytes a cycle, a
measurement without a target. A 1 KB packet holds its transmit record
nearly as long as a 4 KB one, because the wait is the translation and
memory latency. The mean occupancy and the frame rate of the window give
737 cycles, so the 16 records allow about 22 bytes a cycle, and 36% of the
cycles are idle with the records full.

Acknowledgment, timers and rate
===============================

``gdr_ack_gen`` turns immediate requests into descriptors and keeps a queue
of coalescing deadlines ordered by arming tick. When a deadline is reached
it issues ``PA_ACK_FLUSH`` for the QP, and when the queue is full it tells
``gdr_rsp_seq`` to send at once. The descriptor register has a skid entry
behind it, and the request ready is that entry's registered room, so a
timer arm also waits while both hold descriptors.

The timer wheel has 256 slots of one tick and 4,096 entries. A QP takes an
entry before its first packet is outstanding. ACKs and sends only write the
deadline, or that nothing is outstanding, into REQ, and REQ keeps the
entry's handle. The expiry, checked against REQ in pipeline B, is the only
operation that frees or re-inserts an entry: it frees the entry when nothing
is outstanding, re-inserts it when the deadline has moved and otherwise
times the QP out. Deadlines beyond the wheel's span are re-inserted in
steps. Re-inserts and frees wait in skid buffers before the wheel's
command register, so their readies are registers, and the expiry port is
driven from a register that is filled straight from the list walk when
the expiry queue is empty.

The wait after a receiver-not-ready NAK uses the same entry. The execute
stage sets ``rnr_wait`` and ``rnr_psn``, writes the end of the wait into
the deadline and stops the running round by moving ``cursor`` to
``round_end``. While ``rnr_wait`` is set, ACK-driven moves leave the
deadline alone and no hole round, go-back or selective resend starts. The
expiry that finds the deadline reached and ``rnr_wait`` set starts a
go-back round at ``rnr_psn`` and re-inserts the entry at the retransmission
deadline instead of timing the QP out. The wheel cannot move an entry
that is already queued, so a wait shorter than the entry's remaining time
ends at that entry's expiry. The interface specification gives the bound.

Rate limiter
------------

The token bucket of a QP lives in REQ (``tokens``, ``charge``,
``refill_time``, ``rate``, ``rate_time``, ``rate_cut`` and ``rate_seq``),
so it is written back and filled with the rest of the line. Only pipeline B
operations write it, and they only copy values or make short adds.
``gdr_rate_limiter`` does the arithmetic in a pipeline of its own beside
pipeline B, so no multiply sits in the execute loop.

Every pipeline B write of a limited QP enters the limiter, which keeps a
copy of the bucket per cache slot. Ten stages bring the bucket forward to
the tick of the cycle in which it enters. Each multiply is made of three 16
by 16 partial products in one stage and their sum in the next, and no stage
holds more than one 32-bit add ahead of a compare or a multiplexer.

.. list-table:: Rate limiter stages
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - Ticks since ``rate_time``, recovery periods, the level before refill
   * - 2
     - Ticks since ``refill_time``, room below RL_BURST and RL_MAX_RATE, the
       rate time after whole periods
   * - 2 to 4
     - Cut product (base rate times RL_CUT) and recovery product (periods
       times RL_STEP)
   * - 4
     - New rate, recovery to unlimited, refill rate
   * - 5 to 7
     - Refill product (elapsed ticks times the refill rate)
   * - 5
     - Shift for the next power of two at or above the new rate
   * - 7
     - Refilled level capped at RL_BURST, and whether the QP may send
   * - 8
     - Grant written into the slot's grant RAM. Ticks to wait, rounded
       down by the shift.
   * - 9
     - Wait of at least one tick and at most 64
   * - 10
     - Release of an open slot, or the deadline on the pacing wheel for a
       closed one

The scheduler reads the slot's grant with each turn and sends it to
pipeline B in the operation's unused receive-event field. ``PB_SEND``
takes the grant only when its ``rate_seq`` and QPN match REQ, and a limited
``PB_SEND`` without a matching open grant is refused. A CNP increments
``rate_seq``, so a grant computed before it is never taken.

Retransmissions take no grant. ``gdr_retx`` adds one MTU to ``charge`` in
the execute stage of each ``PB_CONFIRM`` that finds the PSN inside the
window and the QP live. Cursor steps, selective resends and the holes of a
recovery round all pass that confirm exactly once, and the holes exist only
after the execute stage, so the confirm is the one place where every
retransmission can be charged. A confirm that the bitmap check or the ACK
snoop of the transmit side then discards is charged all the same.

After every write of a limited QP the scheduler holds the slot out of the
ready set until the limiter releases it, so no turn reads a grant older
than the context. Only the newest computation of a slot releases it. The
limiter finds a newer one while the bucket is in stage 9, so a write of the
slot in the cycle of the release is not seen there. The scheduler then keeps
the slot held, because a write wins over a release of the same slot in one
cycle. A QP that is not limited never waits, so with no CNPs the limiter
changes no latency.

A released slot goes into a queue of four in the ready set, and its turn is
read ahead of the round robin. The bucket goes on filling while the QP
waits for its turn and is capped at RL_BURST, so a QP that waited behind
every other ready QP would lose its rate whenever RL_BURST is close to one
packet. With the turn queue kept short while turns wait for the new-job
queue, the released QP's packet starts within two places of that queue.
An entry whose slot is no longer ready when it reaches the head is
dropped, and the slot then waits for the round robin.

A closed slot goes on a pacing wheel of 64 one-tick positions in the
limiter, with a linked list per position and one pop every two cycles. Its
wait is the missing bytes shifted right by the rounded-up logarithm of the
rate, which is never more than the exact quotient, so the deadline can be
early but never late. When the deadline comes, the slot's stored bucket is
brought forward again and the slot is released or put back on the wheel. A
deadline already passed goes on the cursor's own position, and one more
than 63 ticks ahead goes on the last position, 63 ticks ahead of the
cursor, from which it is put back on the wheel.
The pacing wheel is separate from the timer wheel because a QP's timer
entry carries its retransmission deadline and an entry cannot be moved
earlier.

READ and atomic responder
=========================

The sequence tracker hands each accepted READ or atomic to the responder's
table of 32 entries (``gdr_rdat_table``), marked as held when it is ahead of
``epsn``. A release names the QP, the new ``epsn`` and the placement ticket of
the commit that moved it. The table then matches every held entry of the QP
below ``epsn`` and queues them lowest PSN first, one every two cycles. The
entry of lowest PSN is picked by a tree of pairwise minima over the 32
entries, in which the lower entry wins a tie. A
release for a QP with no held entry is taken in one cycle. A flush marks
every entry of the QP. Held entries leave at once, and running ones stop
issuing and leave once their last read has returned. The sequence tracker
flushes a QP that enters the error state or whose packet finds it out of
READY. A MODIFY whose new CFG is not READY flushes the QP as well, without
waiting for a packet. Pipeline A writes the new CFG at its execute stage,
and ``ctx_rspseq_cmd_flush_valid`` takes the execute slot of that write, so
the flush stays in order with the QP's requests. A READ waits at the head
of the run queue while an atomic of its QP is in the atomic engine.

The READ engine (``gdr_rdat_read``) cuts one READ at a time into responses of
one MTU. Each response reserves its cells in the transmit buffer, is
translated in one or two pieces (one per 4 KB page) and read through
``DMA_RDRSP``. The beats come back in order on that ID, and a fill stage
shifts them so that the payload starts at byte 0 of its first cell, as the
scheduler's transmit side does. Responses retire in order from a ring of 16
records. A whole one goes to the framer as a ``TXC_RESP`` descriptor, and the
cells of a failed or flushed one are freed by following a copy of their
links. The engine keeps at most 512 cells reserved, which covers the
400-cycle memory at line rate with 4 KB responses.

The READ engine is split into three modules along its stages.

.. list-table:: READ engine modules
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents and interface
   * - ``gdr_rdat_read``
     - Cuts the current READ into responses, keeps the ring of 16 records
       and the fill stage that writes cells. It hands each response to the
       fetch stage as a ``gdr_rdat_work_t`` (record, address, one or two
       pieces, key, domain) and retires records in order into the output
       stage as a ``gdr_rdat_retire_t``.
   * - ``gdr_rdat_read_fetch``
     - Translation and DMA reads of each piece. It returns a failed
       translation with its record, and for every read a
       ``gdr_rdat_plan_t`` (record, beats, first piece, byte shift) that
       the fill stage pops at the read's last beat.
   * - ``gdr_rdat_read_out``
     - The retire register, the response queue that forgets flushed QPs,
       the error queue and the chain free of dropped responses. It frees the
       table entry with the READ's last record, or reports a failed READ
       once, with that record, and leaves the entry to be freed with the
       error.

The atomic engine (``gdr_rdat_atomic``) holds four atomics. Each is
translated, reads its 8 bytes through ``DMA_ATOMIC`` once no older atomic of
the same word is between its read and its write response, computes the new
value in its own stage and writes it with byte strobes. After the write
response it retires in order, handing the atomic response to the framer and
the atomic-done event (or the error of a failed atomic) to a queue for
pipeline A.

Results and errors for pipeline A never hold up the engines, because
pipeline A stops while placement's queue is full and placement may be
waiting for an atomic. Each event keeps its table entry until pipeline A
takes it, and the entry is freed then. The atomic engine's event queue and
the READ engine's error queue have one place per table entry (32), so
neither ever refuses an event, and a slot or a READ record retires as soon
as the framer has room. A READ reports its first failure once, with its
last record. While pipeline A stops, the table fills and new READs and
atomics are refused at HEAD for want of an entry, as the checks require.

A packet that follows an atomic of its QP must not be written before the
atomic's write response, or the atomic's write would land on its data.
The responder therefore gives placement a guard (``gdr_place_guard_t``),
registered once, in which every atomic is named by its QP:

.. list-table:: Parts of the guard
   :header-rows: 1
   :widths: 25 75

   * - Part
     - Contents
   * - Slots
     - For each of the four slots whose write response is outstanding, the
       QP, the ticket that released the atomic and, once translated, the
       physical 8-byte word
   * - Queued
     - For each of the 32 table entries that holds an atomic that runs but
       has not reached a slot, the QP and the ticket
   * - Scan
     - The QP and ticket of a release the table is scanning
   * - Hand-over
     - For each of the 32 places of the sequence tracker's hand-over queue,
       the QP of an atomic that runs at once or of a release

Placement holds a ticketed packet that writes bytes in a gate stage ahead
of the mover while a slot of its QP released at or before its ticket has no
word yet or a word that one of the packet's pieces covers, while a queued
atomic or a scanned release of its QP has a ticket at or before its own, or
while the hand-over queue holds an event of its QP. A piece never crosses a
page, so the compare is a page match and a word range within the page. The
wait is computed into a register from the job and the registered guard. An
atomic moves from the hand-over queue to the table, a held one through the
scan, and then to a slot, each move showing it in the next part in the same
cycle as it leaves the last, so a held packet only sees its true reasons go
away and the one-cycle delay is safe. READ responses and atomic results of
the requester, and drops, never wait, and nothing of another QP holds a
packet.

A hand-over event carries no ticket, so a packet may also wait for an
atomic or release of its QP that came after it. That wait is short, because
the hand-over queue drains whatever placement does: a request finds the
table entry it was given at HEAD, a release waits only for a scan, and an
answer from a replay record only for the framer. Nothing the guard names
waits for placement behind the held packet. An atomic waits only for the
tickets handed out before its own, and its slot, its table entry and the
hand-over queue free themselves without pipeline A.

Placement stays in order, so every packet behind a held one waits too,
also those of other QPs, until the atomic's write response.

The result is kept in one of four replay records in the QP's context line.
The records (REC) are cached beside RSP in pipeline A's bank of 1,024 lines,
so they are filled, forwarded between back-to-back operations and written
back exactly as RSP is, and the execute stage sees them next to RSP. The
result comes back as an atomic-done event of pipeline A
(``PA_ATOMIC_DONE``). When the line has been evicted meanwhile, the event
misses, waits in the QP's pending list and refills the line like any other
event, so no slot is pinned while an atomic is on AXI.

Hand-over
---------

``gdr_rsp_rdat``, inside ``gdr_rsp_seq``, connects the sequence tracker to
the responder. Its record logic sits in the execute stage of pipeline A.
It compares the request's PSN with all four records, clears the records
behind a sane ``oldest_psn``, and gives a new atomic a free record or the
record of the oldest PSN. Records are taken at acceptance, so an atomic held
ahead of ``epsn`` needs no second pass through pipeline A. A
``PA_ATOMIC_DONE`` event writes its result into the record that holds its
PSN.

The execute stage classifies a READ or atomic as it does a WRITE, and the
hand-over turns its verdict into one event for the responder:

.. list-table:: Events to the responder
   :header-rows: 1
   :widths: 28 72

   * - Operation
     - Event
   * - New READ or atomic, committed at ``epsn``
     - Request that runs at once
   * - New READ or atomic, marked in the bitmap
     - Held request, dropped in the stage after execute when the bitmap
       shows the PSN marked already (a duplicate ahead of ``epsn``)
   * - Duplicate READ older than ``epsn``
     - Request that runs at once
   * - Duplicate atomic older than ``epsn`` with a done record
     - Answer carrying the stored value, queued beside the atomic engine's
       responses
   * - ``PA_ADVANCE`` that moves ``epsn``
     - Release with the new ``epsn``
   * - Error event, a request that puts the QP in error, or a request of a
       QP whose CFG ``state`` is not READY
     - Flush

Events wait in one queue of 32 in the order of pipeline A, which the
execute stage counts in its ready budget like its other queues. A request
that runs at once waits at the head while the table is scanning for a
release, so it never passes the held requests that the release is queuing.
Each event takes the placement ticket that the tracker will give the next
placed packet, counted from the tracker's placement requests, so a READ or
atomic waits for the write responses of every WRITE before it.

The hand-over counts the entries it has promised and the table has not yet
shown as taken in its free count, which lags by two cycles. A request at
``epsn`` is accepted while one entry is left and any other while two are.
When no entry is left, a new request gets a selective NAK
(RX_DROP_RESOURCE), and a duplicate READ is dropped without an answer.

The hand-over also keeps the QP and PSN of each of up to 32 held requests,
from the cycle it queues the request until it queues a release past the
PSN or a flush of the QP. The execute stage counts the entries of its QP,
plus a held request of the QP in the stage after execute, and a READ or
atomic ahead of ``epsn`` is accepted only while the count is below eight.
Otherwise it gets the selective NAK of a missing entry.

Outstanding-request table
=========================

At the requester, ``gdr_read_req`` holds every READ and atomic request whose
response is not yet complete and written. It has 64 entries. A request
takes one entry and one PSN, and a READ of more than 256 MTUs is sent as
several requests with an entry each. The tag that a request carries, and
that every response returns, names the entry and its generation.

.. list-table:: Requester tag
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Meaning
   * - 5:0
     - Entry
   * - 13:6
     - Generation, incremented each time the entry is freed
   * - 31:14
     - 0

A response whose generation differs from its entry's belongs to an earlier
use of the entry and is dropped, so a late response never lands in the
buffer of a newer request.

Entry state
-----------

Each entry is split by how it is read.

.. list-table:: Entry state
   :header-rows: 1
   :widths: 30 22 48

   * - Contents
     - Held in
     - Written
   * - WQE index, READ or atomic, MTU, last response index, request length,
       request start within the WQE
     - ``gdr_ram_1r1w``, 64 x 91 bits
     - When the scheduler takes the entry
   * - Local target: ``laddr`` plus the request start, ``lkey``, domain
     - ``gdr_ram_1r1w``, 64 x 112 bits
     - When the transmit side reads the WQE
   * - Bitmap of claimed response indices
     - ``gdr_ram_1r1w``, 64 x 256 bits
     - By the response pipeline
   * - QPN, PSN, generation, committed responses, writes outstanding,
       flags (fresh, complete, failed, killed, reported, acked, waiting,
       resend, held, taken)
     - Flops
     - Every stage
   * - Open HEAD and its response index
     - Flops
     - By the response pipeline, at an accepted HEAD and at its TAIL
   * - WQE index, WQE opcode bits 2:0, last request of its WQE
     - Flops
     - When the scheduler takes the entry

QPN and PSN sit in flops so that a lookup by QPN and PSN, and the kill of a
QP that enters the error state, compare all 64 entries in one cycle. The
bitmap RAM is never cleared. A newly taken entry is marked fresh and reads
as empty until its first bitmap write.

Response pipeline
-----------------

Response events leave pipeline B's execute stage in ``gdr_retx`` with the
QP state they found, and wait in a queue that ``gdr_retx`` counts in its
execute-ready budget. The table takes one event a cycle. Stage 0 reads the
three RAMs at the tag's entry. Stage 1 checks the event against the entry,
writes the bitmap and issues the placement request. The bitmap written in
one cycle is forwarded to a read of the same entry in the next, so
responses of one request may follow each other back to back.

A response is usable when its QP is live, the entry is held and neither
failed nor killed, the generation, QPN and PSN match, the opcode matches
the entry's kind, and for a READ the offset is a multiple of the MTU, names
an index up to the last one, and the payload length is the MTU (the rest of
the request for the last index). Its index must not be claimed yet.

.. list-table:: Response events
   :header-rows: 1
   :widths: 14 86

   * - Event
     - Action
   * - HEAD
     - A usable READ response claims its index and is placed cut-through.
       Otherwise its cells are freed and, with the QP live, it is counted
       in RX_STALE. The HEAD stays open until its TAIL.
   * - TAIL
     - With a good CRC and MAC status the open HEAD commits. Otherwise its
       index is released, and the bytes already written are overwritten
       when the range is asked again.
   * - FULL
     - A usable response with a good CRC and MAC status claims and commits
       at once. A READ response is placed from its cells, and an atomic
       result (``orig``) is written as 8 bytes. Anything else is dropped,
       and counted in RX_STALE when its CRC and MAC status are good and the
       QP is live.

Responses of different QPs interleave in the stream. Pipeline B replays the
events of a QP that missed in the cache in between another QP's HEAD and
TAIL, which the specification allows across QPs. Within one QP the HEAD and
TAIL of a response always follow each other, with no event of that QP in
between. The open state is therefore kept per entry: an accepted HEAD sets
its entry's open flag and records its response index, and the TAIL that
carries the same entry, generation and QPN commits or releases that index
and clears the flag. A TAIL whose HEAD was refused finds no open flag of its
QP and does nothing. Each QP has at most one open response and each entry
at most one, so at most 64 responses are open at once and none waits for
another. The checker ``gdr_read_req_resp_chk`` tracks the open response of
every QPN and fires when a HEAD or FULL of a QP comes while its response is
open, or a TAIL while none is.

Retirement
----------

An entry retires once it has no placement write outstanding and it is
complete (every response committed), failed (a placement reported an error)
or killed (its QP entered the error state). A retiring entry that was not
killed is reported to ``gdr_retx`` with its QPN, PSN and status, which is
OK or the failed write's status. An entry with an open HEAD never retires.
So an entry is freed only after its last AXI write response, also when its
QP is in error. A freed entry returns to the free list and its generation
advances.

What follows the report depends on the status.

.. list-table:: Entry after its report
   :header-rows: 1
   :widths: 26 74

   * - Request
     - Entry
   * - Failed
     - Stays open (``reported``) until pipeline B has taken the report,
       which moves the QP to error and kills the entry. The probe shows it
       open all that time, so the walker cannot complete its WQE with
       status OK before the failure reaches pipeline B.
   * - OK, its PSN acknowledged
     - Freed, or held when it is the last request of its WQE
   * - OK, its PSN not yet acknowledged
     - Waits (``waiting``) for the ACK that covers it. It is no longer open,
       but a retransmission of its PSN sends it again whole (`Missing
       ranges`_). Once the probe of a live QP shows its PSN before
       ``acked_psn`` it is freed, or held when it is the last request of its
       WQE. A kill frees it.

Each entry notes the acknowledgment in ``acked`` from the probe of every
operation of a live QP in pipeline B's execute stage (`Acknowledgment of
READ and atomic requests`_), before or after its retirement. The report
itself enters pipeline B and probes the QP, so a request acknowledged
before it retired is freed or held at once.

The last request of a WQE is held because its WQE's completion entry needs
the opcode. A held entry is no longer open in the probe, so the walker
passes it. The completion run asks the table with
the QPN and WQE index of each entry it writes, and the table compares every
held entry at once. The held entry answers with its opcode, is marked taken
when the entry is written, and is freed in a later cycle. A held entry is
also freed when its QP is killed, except when the kill comes with a flush
run (the QP entered the error state), which takes it like any other run. The
free list takes one entry a cycle, and a held entry goes first, so
retirement waits a cycle when both are ready.

A waiting entry keeps its table entry until its ACK arrives, and a held
one until the walker reaches the end of its WQE. With an earlier request of the QP still open, the held entries behind
it wait too, and fewer entries are left for the other QPs until the open
request completes or times out.

Missing ranges
--------------

When the last response of a request commits while others are missing, or
when ``gdr_retx`` looks the request up by QPN and PSN (a timeout's sweep,
or a retransmission of its PSN), the bitmap goes to the range walk
(``gdr_read_req_walk``). The walk takes three cycles for each run of
unclaimed indices, one to find its start, one to find its end and one to
turn it into bytes. It hands the scheduler one range at a time: QPN, PSN,
tag, WQE index, request start, the range's offset within the request and
its length in bytes, capped at the request length. The scheduler sends
each range as a READ request under the original PSN and tag, so a
re-request needs no new PSN and no window space. For an atomic the one
range is the atomic itself. A walk stops when its entry is freed, fails or
is killed meanwhile.

Once the acknowledged PSN has passed a request whose response is still
incomplete (``acked`` set), only two causes may send its ranges: a
timeout's sweep that looked it up (``swept``) and the commit of its last
response (``drawn``). Otherwise the walk stops and the open check by tag
answers no, so a range that a go-back asked for before the ACK is dropped
at the range check or at the framer. A complete request that the
acknowledged PSN has passed is never sent again.

Every lookup carries the number of the place it holds in the transmit job
order (``hold_seq``, `Transmit path`_). Stage 1 hands the number to the
entry that the lookup walks, now or after a deferral, unless the entry
still keeps an older number, and every range of the entry's current
request carries it in ``hold``. ``gdr_read_req_hold`` counts each entry's
ranges from the scheduler's take until ``gdr_retx`` reports them from the
execute stage (``retx_rdreq_range_done_valid``), and frees the place with
``rdreq_sched_hold_done_valid`` once the entry has nothing left to walk or
offer and no range in flight. A lookup that walks no entry frees its place
at stage 1. A sweep gives its one number to every entry it walks, so a
number is freed only when its last holder lets it go, and at most one
place is freed in a cycle.

A lookup of a request whose response is complete but not acknowledged
walks an empty bitmap, which gives the whole request as one range, and
marks the entry ``resend``. The open check by tag then answers yes and the
range check answers that no response has arrived, so the whole request
leaves. The responder executes it as a duplicate (a READ again, an atomic
from its replay record) and acknowledges it. Its responses find their
indices claimed and are dropped as stale.

A sweep is split into single lookups by ``gdr_read_req_sweep`` ahead of
stage 0. It holds one sweep at a time and passes four PSNs a cycle. Each
cycle it compares every entry with the sweep's QPN and the next four PSNs
before ``sweep_end`` and posts a lookup for the first open request it
finds, so the lookups, their walks and their ranges follow in PSN order.
Requests that are complete, failed, killed, held or waiting for their ACK
are passed over, because a request below ``acked_psn`` must not be sent
again whole. A single lookup from ``gdr_retx`` goes through in any cycle in
which the sweep posts none, and a second sweep waits until the first one
ends. The lookups it posts have ``sweep`` set, which marks their entries
``swept``, and the sweep ends with a close lookup that matches no entry and
carries the sweep's number behind its last post. The QP of a running sweep
counts as walking (``walking``, ``rdreq_retx_job_busy``), so the round that
the timeout starts sends its first job only after the last range of the
sweep has been made. A span of 256 PSNs takes 65 cycles.

Stage 0 takes a lookup in any cycle and an event whenever the placement
queue has room, and neither waits for room in the range queue. A walk that
finds the range queue full is deferred instead. Its entry is marked and
joins the rewalk queue of 128, in the order of deferral. While that queue
holds a walk, every later walk is deferred as well, so the ranges of a QP's
lookups leave in the order of the lookups, which is their PSN order. The
walk at the head of the queue runs again in a cycle when stage 0 takes no
lookup or event and the range queue has room, one every other cycle. The
deferred walk reads the bitmap of that cycle, so it leaves out responses
that arrived meanwhile. A new request that takes the entry clears its mark,
and the stale copy in the queue is dropped when it reaches the head. An
entry has at most one live copy, and the queue is sized for one stale copy
of every entry besides. The checker of ``gdr_read_req_resp`` asserts that
it never overflows and that no walk passes a deferred one. Lookups must
not wait for the scheduler, because its ranges enter pipeline B behind the
operations that make lookups, and the retransmission unit stops pipeline B
when its lookup queue fills. Holding lookups for room in the range queue
would close that loop and stop the engine.

A queued placement whose entry was killed meanwhile is flagged by
``rdreq_place_req_cancel``, and placement takes it as a drop, which frees
its cells and writes nothing, so nothing lands after its QP entered the
error state. The request itself never changes while it waits. The entry's
count of writes outstanding drops when the cancelled request is taken,
because no done comes back.

Modules
-------

The table is split into five modules besides the range walk.
``gdr_read_req`` keeps the entry state in flops, the free list, retirement,
the report queue and the cancel of killed placements. The other four read
the entry state it passes them as whole vectors.

.. list-table:: Outstanding-request table modules
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents and interface
   * - ``gdr_read_req_match``
     - Every compare over all 64 entries in one cycle, with no state of its
       own: the lookup by QPN and PSN, the probe of open requests, the job
       probe, the completion lookup by QPN and WQE index, and the open check
       by tag
   * - ``gdr_read_req_sweep``
     - The sweep of a timeout, split into single lookups in PSN order
   * - ``gdr_read_req_hold``
     - The place in the transmit job order that each entry keeps for its
       ranges, the count of ranges between the scheduler and the execute
       stage, and the release of places
   * - ``gdr_read_req_resp``
     - The three RAMs, the bitmap copy for the range check, stages 0 and 1
       of the response pipeline, the placement and walk queues and the range
       walk. It returns the stage 1 decision (commit, completion, claim,
       placement and open HEAD) that ``gdr_read_req`` applies to the entry
       state.

Placement of responses
----------------------

``gdr_placement`` takes the table's requests beside the merged drops of
the cache and ``gdr_retx``, and places them without a placement ticket. A READ response is translated with
its ``lkey`` and the ``local_write`` right, split at the 4 KB page boundary
and written from its cells like a WRITE. An atomic result is written as 8
bytes from ``orig``, little endian at the WQE's ``laddr``, and the cells of
its response are only freed. Every placed request returns exactly one done
(``place_rdreq_done``) with its entry and status, which is OK or the status
of the first of its pieces that failed translation or its write. A failure
raises no QP error in placement, because the table fails the request and
its report carries the status.

Every request input of placement has a registered ready. The requests of
the sequence tracker, the cache and ``gdr_retx`` wait in one-entry holds
that pass a request straight to the segment register when it is free. The
table's request is never held, because it can be cancelled until it is
taken, so its ready is decided from the holds and the turn flops alone. A
held request whose turn it is goes first, and a request that arrives in
the same cycle as the table's waits one cycle in its hold.

Acknowledgment of READ and atomic requests
------------------------------------------

A READ or atomic request is open from the moment the scheduler takes its
entry until the entry retires OK or is killed. ``gdr_retx`` probes the table
in its execute stage with the QP, ``oldest_psn``, the PSN a job would resend
and the new ``acked_psn``, and the table compares all 64 entries at once.
The probe also says whether the operation belongs to a live QP on a good
line (``live``). Only such a probe marks entries acknowledged.

.. list-table:: Probe answer
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``block[k]``
     - PSN ``oldest_psn`` + ``k`` (``k`` from 0 to 3) is an open request
   * - ``job``
     - The PSN of the retransmission job is an open request, or one that
       waits for its ACK
   * - ``below``
     - An open request lies between ``oldest_psn`` and the new ``acked_psn``
   * - ``any``
     - The QP has an open request
   * - ``held``
     - The QP has a request that waits for its ACK or is held for its
       completion entry
   * - ``walking``
     - A lookup of the QP still has ranges to issue

The completion walker stops at an open request, so ``oldest_psn`` is the
earlier of the cumulative ACK and the oldest open READ or atomic. A held
request (`Retirement`_) is not open and does not stop it. A blocked
walker does not keep ``retx_active`` set. The retiring entry's report enters
pipeline B as ``PB_RDREQ`` (aux bits 23:0 the PSN, bits 39:32 the status),
which walks the QP on and completes the WQEs behind the request in order.
A report with a failed status moves the QP to error with that status, and
the flush gives it to the failed request's WQE.

The window is measured from ``oldest_psn``, so an open request also holds
the send window, and the scheduler's atomic window can read ``oldest_psn``
directly. Atomic ``k`` has its complete, written response once
``oldest_psn`` has passed its PSN.

A whole READ or atomic response with good CRC and MAC status acknowledges
its request's PSN and every PSN before it, as an ACK would, so a lost ACK
never leaves a READ with all its data to time out. Only ACKs move
``acked_psn`` while the QP holds a retransmission bitmap, because they also
clear the marks it passes. Every response of the QP also moves the
deadline on, so a long READ whose data still flows does not time out.

The timer stays armed while the QP has an open request. A timeout whose
probe shows an open request below ``acked_psn`` (``below``) asks the table
for a sweep (``retx_rdreq_lookup`` with ``sweep`` set), which starts at the
first open request among the four PSNs from ``oldest_psn``, or at
``oldest_psn`` when they hold none, and ends at ``acked_psn``
(``sweep_end``). The table then re-requests the missing ranges of every
open request of the QP in that span (`Missing ranges`_), so one timeout
recovers every READ and atomic whose responses were lost below the
acknowledged PSN. A retransmission job or a selective NAK for the PSN of
an open request looks it up instead of resending the request, which also
covers an open request at or above ``acked_psn`` in the timeout's round.
Each such lookup leaves the execute stage as a post of its own kind
(``lookup`` in ``post_carry_t``) and passes the bitmap stages like a single
job. It is dropped in the second stage when the QP's bitmap marks its PSN,
because the responder holds a marked request, and a kept one enters the
lookup queue from the third stage. A request below ``acked_psn`` lies
outside the span and is never marked. The execute stage counts the lookups
in the three stages in the room it keeps in the lookup queue.

The holes of a SACK round are found after the execute stage, so the probe
there never sees them. As a hole leaves the expander, ``gdr_retx`` asks the
table whether its QPN and PSN are an open request or one that waits for its
ACK (``retx_rdreq_job_probe``). Such a hole does not go to the locator,
because the request would leave without its tag and length. It becomes a
lookup instead, unless the bitmap stages push a lookup in the same cycle or
the lookup queue holds ``OUT_DEPTH - EXEC_SLACK - BITMAP_STAGES - 1`` or
more, which keeps the room the lookups in the bitmap stages and the execute
stage's operations in flight need. A hole dropped that way is looked up by
the timeout's round.

The transmit side keeps a QP's packets in the order they are made, so the
ranges of a lookup must be made before the next job of the round. A
retransmission turn is therefore declined, and the expander emits no hole,
while a lookup of the same QP still has ranges to issue in the table. The
table marks each entry whose lookup is in its stages, whose walk is queued,
deferred or running, or whose range waits for the scheduler, and answers
for the QP of the execute stage's probe (``walking``) and for the QP of the
hole at the expander's head (``rdreq_retx_job_busy``) by comparing the
marked entries' QPNs. Other QPs' turns and holes go on. A lookup on its way
to the table, in the bitmap stages or the lookup queue, holds every QP for
the few cycles it takes to reach the table.
A hole was unmarked when its search read the bitmap, but a mark that an ACK
sets while the hole waits in the expander or the locator does not stop its
lookup, and a re-request has no confirm.

When the QP enters the error state with an open request below
``acked_psn``, the flush counts from the first open request among the four
PSNs from ``oldest_psn``, or from ``oldest_psn`` when the probe shows none
there, so only WQEs before the first open request complete OK.

``gdr_retx`` kills the QP's entries when the QP enters the error state, and
on the next operation of a QP that a MODIFY took out of READY while it still
has open or held requests. A QP with a READ in flight has its timer armed,
so that operation comes at the latest with the timer's expiry. A kill that
comes with the flush run of a QP in error (``retx_rdreq_kill_keep``) leaves
the held entries to the run.

An operation on a failed line (``ctx_exec_b_failed``) kills nothing, and a
timer expiry on one puts its entry back on the wheel 256 ticks ahead
instead of freeing it, because the line in host memory still names both and
a MODIFY that reads it back lets the QP resume.

A MODIFY to ERROR puts the QP in the error state on its next operation in
pipeline B, which sets ``error`` in REQ and starts the flush run with status
FLUSHED for the oldest incomplete WQE. Responses still arriving are
dropped, placement writes on AXI complete and their data is discarded, and
each entry is freed after its last write response.

Either pipeline can see the MODIFY first. The one that does sets its own
``error`` bit, counts the transition in QP_ERRORS and sends an error event
with status FLUSHED to the other pipeline, which sets its bit without
counting. Both bits are therefore set even when only one side of the QP
has traffic. If both pipelines see the MODIFY within the few cycles that
an error event takes, the transition is counted twice.

Connection in this version
--------------------------

The table is wired to ``gdr_retx``, ``gdr_placement`` and the scheduler,
which takes an entry for every request, with the WQE's opcode and whether
it is the WQE's last request, and sends the table's missing ranges
(`READ and atomic requests`_). The completion run writes the opcode of the
held request into an OK entry, and 0xFF into every other entry.


Memory protection, DMA and completions
======================================

The region table has 1,024 entries. The translation cache is 4-way with
512 entries for 4 KB and 2 MB pages, with up to eight page-table reads in
flight and results returned to each client in its request order. The
table keeps each region's end (base plus length, 65 bits) in place of its
length, formed as the write passes a register on its way in, so the bounds
check behind a table read is two compares. A register read gives the length
back from the end and answers in 5 cycles. Both copies of the table are read
from address registers loaded a cycle ahead, so no port reaches a macro pin.
The translation unit offers its port to one client a cycle ahead, round
robin among the clients that ask, and parks the offer on placement while
none asks, so a placement request is taken in the cycle its valid rises. A
result found with the client's order queue empty leaves straight from the
resolve stage, which keeps the hit latency at 5 cycles with the extra
request register. The
transmit side translates ahead of its payload reads, so a stream that
touches a new page with every packet still keeps enough reads in flight.

A page-table read fetches the whole aligned 64-byte beat of eight
entries, and the last four beats read are held beside the cache
(``gdr_mpt_beats``). A lookup that misses in the cache takes its entry from
a held beat at the hit latency, and starts a read of its own only when no
held beat has it. Only the page of the lookup that started a read is filled
into the cache. A lookup that misses in the cache on the third entry of its
beat or a later one also reads the next beat ahead, when the region covers
nine pages past the request, no miss entry reads that beat already and two
miss entries are left beyond those that admission keeps. A walk through a
region, such as a stream of SENDs into consecutive receive buffers, then
finds each page known about six pages before it is touched. That covers
one page-table read at the 400-cycle memory while a page lasts more than
about 70 cycles. A lookup that misses while its beat is still being read
reads it again, because a miss entry answers for one page only.

The DMA unit gives each client its own AXI ID, arbitrates AR and AW round
robin, counts the 64 reads and 32 writes outstanding, keeps W in AW order
with a small order FIFO, and routes read data and write responses by ID.
Every read client reserves room before it asks, so RREADY stays high.
Each client request waits in a skid buffer of its own ahead of the
arbiter, so a client's ready is a register and never follows another
client's valid. A request can reach AR or AW one cycle after it is
accepted.

The completion writer keeps the CQ table, writes each entry once
``place_done_ticket`` has passed its ticket, and writes MSIs after the
entry's write response.

RAMs
====

Every array over 4,096 bits sits behind ``gdr_ram_1r1w``, whose read data
is defined only in the cycle after a read. On ASAP7 the wrapper builds the
array from tiles of the platform's one-read, one-write fakeregfile macros,
``fakeregfile_64x64`` for arrays of up to 64 words and
``fakeregfile_128x64`` for deeper ones, in rows of 64-bit columns. A
whole-word write is held for one cycle in a register whose address and
enable are copied once per row of tiles, so no user logic drives the write
pins of a whole array. A read of the held
address takes the held word and leaves the macro idle. A write with byte
strobes waits in a buffer instead while a read of its address would meet it.
Neither changes the read latency of one cycle.

.. list-table:: Main arrays
   :header-rows: 1
   :widths: 40 30 30

   * - Array
     - Entries
     - Wrapper
   * - Context CFG (two copies), RSP, REQ
     - 1,024 each
     - ``gdr_ram_1r1w``
   * - Cache tags and LRU
     - 256 sets of 4 ways
     - ``gdr_ram_1r1w``
   * - Pending pool
     - 256
     - ``gdr_ram_1r1w``
   * - Receive and transmit cells, links
     - 1,024 of 64 bytes each
     - ``gdr_ram_1r1w``
   * - Out-of-order and retransmission bitmaps, retransmission resent words
     - 256 of 256 bits each
     - ``gdr_ram_1r1w``
   * - Outstanding-request table: bitmaps, static fields, local targets
     - 64 each
     - ``gdr_ram_1r1w``
   * - Send WQE buffer, receive WQE buffer
     - Set by the scheduler, 64
     - ``gdr_ram_1r1w``
   * - Region table, translation cache
     - 1,024, 512
     - ``gdr_ram_1r1w``
   * - Timer entries
     - 4,096
     - ``gdr_ram_1r1w``

Flow control
============

Every transfer between units is a valid/ready handshake carrying a packed
struct from ``gdr_pkg``, and the checkers assert the handshake rules on each
one. Beyond that, no unit loses work for lack of space:

* The parser checks buffer space for the whole packet at the header verdict
  and otherwise holds ``rx_axis_tready`` low only while its event output is
  full.
* The cache drops a packet only at its HEAD and only for a full pending pool
  or full miss entries, and reserves the TAIL's entry with the HEAD.
* Execute units keep output space for everything the cache may have issued.
* Read clients of the DMA reserve their buffer space before the read.
* The transmit side allocates cells before reading payload and starts a
  frame only when its whole payload is in the buffer.
* Doorbells are backpressured, never dropped.

Unit interfaces
===============

Port names follow ``<source>_<destination>_<meaning>``. A handshake is
valid and ready unless the table says "no ready", in which case the
receiver always accepts or the timing is fixed.

.. list-table:: Receive side
   :header-rows: 1
   :widths: 36 24 40

   * - Interface
     - Payload
     - Notes
   * - ``parser_mpt_event``
     - ``gdr_rx_event_t``
     - HEAD, TAIL, FULL in stream order
   * - ``parser_place_progress``
     - ``gdr_rx_progress_t``
     - No ready, updated every cycle
   * - ``parser_regs_drop[N_DROP_REASONS]``
     - pulse
     - One pulse per dropped frame
   * - ``rx_ctx_event``
     - ``gdr_rx_checked_t``
     - Fixed pipeline, full throughput, in order
   * - ``ctx_rspseq_exec`` / ``rspseq_ctx_rsp_next``
     - ``gdr_pa_exec_t`` / ``gdr_rsp_t``
     - Next state answered in the same cycle
   * - ``rspseq_place_req``
     - ``gdr_place_req_t``
     - Carries the placement ticket
   * - ``ctx_place_drop``
     - ``gdr_place_req_t``
     - Packets dropped at HEAD, cells freed only
   * - ``retx_place_drop``
     - ``gdr_place_req_t``
     - Cells of ACKs, NAKs, CNPs and stale events, freed only. Placement
       takes it in turn with ``ctx_place_drop``
   * - ``rspseq_ackgen_req``
     - ``gdr_ack_req_t``
     - ``now`` sends at once, else coalesces
   * - ``rspseq_cpl_req``, ``retx_cpl_req``
     - ``gdr_cpl_req_t``
     - Fenced on a ticket
   * - ``rspseq_ctx_err``
     - ``gdr_pb_op_t``
     - ``PB_ERROR`` into pipeline B
   * - ``ctx_rspseq_exec_rec`` / ``rspseq_ctx_rec_next``
     - ``gdr_rec_t``
     - Replay records beside RSP, next value in the same cycle
   * - ``rspseq_rdat_req``
     - ``gdr_rdat_req_t``
     - READ or atomic, held or to run at once
   * - ``rdat_rspseq_free_count``
     - count
     - No ready, free entries, two cycles behind the allocations
   * - ``rspseq_rdat_release``
     - ``gdr_rdat_release_t``
     - QP, new ``epsn`` and the placement ticket to wait for
   * - ``rspseq_rdat_flush``
     - QPN
     - No ready, the QP was reset or entered the error state
   * - ``rspseq_rdat_replay``
     - ``gdr_tx_desc_t``
     - Atomic response carrying a stored value
   * - ``place_done_ticket``
     - ticket
     - No ready, every ticket below it is done
   * - ``retx_rdreq_event``
     - ``ort_event_t``
     - READ and atomic responses after pipeline B, in stream order
   * - ``retx_rdreq_kill``
     - QPN
     - No ready, the QP entered the error state
   * - ``rdreq_place_req``
     - ``ort_place_t``
     - READ responses and atomic results, placed without a ticket
   * - ``rdreq_place_req_cancel``
     - 1 bit
     - With ``rdreq_place_req``, its entry was killed, so placement takes it
       as a drop
   * - ``place_rdreq_done``
     - entry, status
     - No ready, one per placed request
   * - ``retx_rdreq_probe`` / ``rdreq_retx_probe``
     - ``ort_probe_t`` / ``ort_probe_hit_t``
     - Answered in the same cycle
   * - ``retx_rdreq_lookup``
     - ``ort_lookup_t``
     - Open request to send again by its missing ranges
   * - ``rdreq_retx_report``
     - ``ort_report_t``
     - Retired request, into pipeline B as ``PB_RDREQ``

.. list-table:: Transmit side
   :header-rows: 1
   :widths: 36 24 40

   * - Interface
     - Payload
     - Notes
   * - ``db_sched_sq``
     - ``gdr_sq_db_t``
     - Send doorbells, with the WQE when inline
   * - ``db_cpl_cq``
     - ``gdr_cq_db_t``
     - CQ doorbells
   * - ``ctx_exec_b`` / ``sched_ctx_req_next``, ``retx_ctx_req_next``
     - ``gdr_pb_exec_t`` / ``gdr_req_t``
     - Next state answered in the same cycle, selected by kind
   * - ``ctx_exec_b_failed``
     - 1 bit
     - No ready, with ``ctx_exec_b``. The operation's slot holds a failed
       line
   * - ``ctx_sched_wb``
     - slot, QPN, ``gdr_req_t``
     - No ready, after every pipeline B write
   * - ``sched_ctx_pin``
     - slot, set or release
     - No ready
   * - ``ctx_sched_evict_req``
     - slot
     - Asks the scheduler to give up a ready QP of a pinned set
   * - ``ctx_sched_slot``
     - slot, owned, QPN
     - No ready, one cycle after each victim choice. The slot now holds
       the line of the QPN, or no line when owned is low (DESTROY)
   * - ``retx_sched_job``
     - ``gdr_tx_job_t``
     - Retransmissions
   * - ``sched_framer_new``, ``sched_framer_retx``
     - ``gdr_tx_desc_t``
     - Only with the whole payload in the buffer
   * - ``ackgen_framer_desc``, ``resp_framer_desc``
     - ``gdr_tx_desc_t``
     - Highest and second priority
   * - ``retx_ctx_err``
     - ``gdr_pa_op_t``
     - ``PA_ERROR`` into pipeline A

.. list-table:: Shared blocks
   :header-rows: 1
   :widths: 36 24 40

   * - Interface
     - Payload
     - Notes
   * - ``gdr_pkt_buffer`` alloc, write, link, read, free
     - cell numbers, 512-bit data
     - Read data one cycle after the request, one writer and one reader
   * - ``<client>_dma_rd_req`` / ``dma_<client>_rd_data``
     - ``gdr_dma_req_t`` / ``gdr_dma_rdata_t``
     - 1 to 4,096 bytes within 4 KB. Data in request order, no ready.
   * - ``<client>_dma_wr_req``, ``<client>_dma_wr_data``
     - ``gdr_dma_req_t``, ``gdr_dma_wdata_t``
     - Bus-aligned beats with strobes
   * - ``dma_<client>_wr_done``
     - error flag
     - In request order, no ready
   * - ``client_mpt_xlate_req`` / ``mpt_client_xlate_rsp``
     - ``gdr_xlate_req_t`` / ``gdr_xlate_rsp_t``
     - In request order per client, no ready on the response
   * - ``regs_ctx_cmd`` / ``ctx_regs_cmd_done``
     - ``gdr_qp_cmd_e`` and QPN
     - Done is a pulse with an error flag
   * - ``regs_tick_count``
     - 32-bit tick count
     - Free running

Latency derivation
==================

Both latency targets are derived from the unit figures below, and the totals
are sums of those figures, not measurements. The testbench measures both
latencies in the ``latency`` test and checks each against its total
exactly. A mismatch is a finding against either the RTL or this
derivation, and neither is adjusted to fit the other. A latency of ``N``
cycles from event X to event Y means Y is first seen ``N`` rising edges
after X. Each step starts at the handshake that ends the step before it,
and every handshake completes in the cycle its valid rises, because the
measurement runs with the engine otherwise idle and the context cached.

Unit figures
------------

Every figure is given once, here, and the derivations cite it by its
label. "Unit" in the source column means the figure was stated with the
unit's design, and "RTL" that it was counted from the unit's registers for
this derivation.

.. list-table:: Unit latencies
   :header-rows: 1
   :widths: 7 20 47 12 14

   * - Label
     - Unit
     - From, to
     - Cycles
     - Source
   * - U1
     - ``gdr_doorbell``
     - W beat accepted, to ``db_sched_sq_valid``
     - 1
     - Unit
   * - U2
     - ``gdr_send_sched``
     - Doorbell accepted, to its ``PB_SQ_DB`` valid at the cache. It is 2
       when a fetched WQE is written to the WQE buffer in the same cycle.
     - 1
     - Unit
   * - U3
     - ``gdr_ctx_cache``
     - Client operation or receive event accepted, to execute valid, on a
       hit with no contention (``CTX_ISSUE_TO_EXEC``)
     - 4
     - Unit
   * - U4
     - ``gdr_ctx_cache``
     - Pipeline B execute, to ``ctx_sched_wb_valid``
     - 1
     - Unit
   * - U5
     - ``gdr_send_sched``
     - ``ctx_sched_wb``, to ``PB_SEND`` valid, for an inline doorbell,
       which is turned straight from the ``PB_SQ_DB`` execute. It is 2 for
       a fetched WQE with nothing else ready and 4 through the round robin
       when other QPs are ready.
     - 1
     - Unit
   * - U6
     - ``gdr_send_sched``
     - ``PB_SEND`` execute, to the inline descriptor valid at the framer
     - 4
     - Unit
   * - U7a
     - ``gdr_tx_framer``
     - Descriptor accepted, to the first ``tx_axis_tvalid``, for an ACK or
       CNP
     - 8
     - Unit
   * - U7b
     - ``gdr_tx_framer``
     - The same, for a two-beat frame with payload (a 32-byte SEND)
     - 10
     - Unit
   * - U7c
     - ``gdr_tx_framer``
     - The same, for a three-beat frame (a 100-byte WRITE)
     - 11
     - Unit
   * - U7d
     - ``gdr_tx_framer``
     - The same, for any frame of six beats or more
     - 9
     - Unit
   * - U8
     - ``gdr_rx_parser``
     - Last beat accepted, to the TAIL or FULL event valid
       (``CRC_LATENCY`` of 4, plus 2). Beat 1 accepted to HEAD valid is
       also 6.
     - 6
     - Unit
   * - U9
     - ``gdr_mem_protect``
     - Receive event accepted, to ``rx_ctx_event_valid`` (two stages and
       the output FIFO)
     - 3
     - RTL
   * - U10
     - ``gdr_rsp_seq``
     - Execute, to ``rspseq_ackgen_req_valid``: the Mark, Find and four
       range stages, then the ACK request FIFO
     - 7
     - RTL
   * - U11
     - ``gdr_ack_gen``
     - Immediate request accepted, to ``ackgen_framer_desc_valid``
     - 1
     - RTL
   * - U12
     - ``gdr_rsp_seq``, ``gdr_placement``
     - Execute, to the ACK request valid once the packet's translation is
       known: the Mark stage, the placement queue and the segment register
       (3), the translation request register (1), a translation hit (5),
       and ``place_known_ticket``, written in the cycle the result arrives
       and joins (1). The ACK request waits for it at the head of its
       queue, so this replaces U10 whenever it is the longer.
     - 10
     - RTL

The framer was budgeted at 3 cycles. The transmit stream never idles
inside a frame, and the CRC trailer is known six cycles after the beat
holding the last payload byte is built, so the framer holds the first beat
until the frame can run to its end without a gap. The output trails the
header builder from the start of each frame, by a margin that depends on
where the payload ends.

Other figures of the units, used by tests but by neither derivation:

.. list-table:: Other unit latencies
   :header-rows: 1
   :widths: 22 58 20

   * - Unit
     - From, to
     - Cycles
   * - ``gdr_pkt_buffer``
     - Read request, to read data
     - 1
   * - ``gdr_pkt_buffer``
     - Initialization sweep
     - 1,025
   * - ``gdr_ctx_cache``
     - Tag sweep after reset
     - 256
   * - ``gdr_timer_wheel``
     - Tick change, to the first expiry of that slot valid
     - 3
   * - ``gdr_timer_wheel``
     - Each later expiry of the slot (2 while inserts or frees wait)
     - 1
   * - ``gdr_regs``
     - AW and W accepted, to BVALID
     - 2
   * - ``gdr_regs``
     - AR accepted, to RVALID
     - 4
   * - ``gdr_regs``
     - QP_CMD write, to ``regs_ctx_cmd_valid``
     - 2
   * - ``gdr_retx``
     - Execute, to the confirm verdict
     - 3
   * - ``gdr_retx``
     - Execute, to the error event and the timer insert or free
     - 2
   * - ``gdr_retx``
     - Execute, to a cursor step's or selective resend's job
     - 8
   * - ``gdr_retx``
     - Execute, to the first job of a hole search, then one a cycle
     - 11
   * - ``gdr_retx``
     - Execute, to the first completion request, then one a cycle
     - 9
   * - ``gdr_completion``
     - Completion accepted, to the DMA write request
     - 3
   * - ``gdr_completion``
     - Entry write response, to the MSI request (not exact)
     - about 4

Inline send
-----------

The figure applies to a ``DB_SQ_INLINE`` doorbell of one beat whose WQE is
a WRITE with inline data, on a QP that is cached, ready and has nothing
queued. The ``latency`` test sends WRITEs of 8 to 29 bytes over IPv4
without a tag, which are frames of two beats like the 32-byte SEND of U7b.

.. list-table:: Inline send latency, last doorbell beat to first transmit beat
   :header-rows: 1
   :widths: 8 66 26

   * - Step
     - From, to
     - Figure
   * - 1
     - Doorbell W beat accepted, to ``db_sched_sq_valid``
     - U1
   * - 2
     - Doorbell accepted by the scheduler, to its ``PB_SQ_DB`` valid
     - U2
   * - 3
     - ``PB_SQ_DB`` accepted, to execute valid
     - U3
   * - 4
     - Execute, to ``ctx_sched_wb_valid``
     - U4
   * - 5
     - ``ctx_sched_wb``, to ``PB_SEND`` valid
     - U5
   * - 6
     - ``PB_SEND`` accepted, to execute valid
     - U3
   * - 7
     - ``PB_SEND`` execute, to the descriptor valid at the framer, with the
       inline payload in transmit cells
     - U6
   * - 8
     - Descriptor accepted, to the first ``tx_axis_tvalid``
     - U7b
   * -
     - Total, target at most 48
     - 26

Receive
-------

The figure applies to an in-order WRITE with ``ack_req`` set, to a page
whose translation is cached, with the transmit port idle and ready. The WRITEs of the ``latency`` test are two
beats long, so the parser gives one FULL event for each.

.. list-table:: Receive latency, last beat of an in-order WRITE to the first beat of its ACK
   :header-rows: 1
   :widths: 8 66 26

   * - Step
     - From, to
     - Figure
   * - 1
     - Last receive beat accepted, to the FULL event valid
     - U8
   * - 2
     - Event accepted by the receive check, to ``rx_ctx_event_valid``
     - U9
   * - 3
     - Event accepted by the cache, to execute valid
     - U3
   * - 4
     - Execute, to the ACK request valid, after the translation of the
       WRITE is known
     - U12
   * - 5
     - ACK request accepted, to the descriptor valid at the framer
     - U11
   * - 6
     - Descriptor accepted, to the first ``tx_axis_tvalid``
     - U7a
   * -
     - Total, target at most 32
     - 32

Throughput
----------

A 4 KB payload over IPv4 without a tag gives a frame of 4,174 bytes, or 66
beats, so the framer can send 62 payload bytes a cycle against the 46.9 of
200 Gb/s at 533 MHz. With the 400-cycle memory model, 46.9 bytes a cycle
needs about 19 KB of payload reads in flight, which is five 4 KB packets,
well within the 64 reads the DMA master allows and the 64 KB transmit
buffer.
