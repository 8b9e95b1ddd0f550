============================
Geldrop-RDMA Design Review
============================

The plan of the engine was reviewed against the requirements before any
design work, by working concrete cases through it: operations that meet on
the same state, full queues, and errors and resets in mid-operation. Its
latency and throughput budgets were recomputed. Each finding below is a
fault shown by a failing case, and each was fixed in the plan before the
RTL was written. A second review of the corrected plan found DR-12 to DR-17.

The findings came from reading the plan and the requirements only. Nothing
was run for them, and no test or model run covers any of them yet. The last
column names what must cover each finding and why it is not yet covered.
The fixes are part of *Geldrop-RDMA Interface Specification* and
*Geldrop-RDMA Architecture*.

.. list-table:: Findings
   :header-rows: 1
   :widths: 7 33 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - An atomic at PSN 500 is committed and acknowledged at once and its
       response is lost. The ACK already moved the requester past 500, so
       the next request frees the replay entry and the resent atomic runs
       twice or is never answered. A READ whose last response is lost hangs
       the same way.
     - high
     - A READ or atomic is acknowledged only by its complete response. The
       oldest unacknowledged PSN is the earlier of the cumulative ACK and
       the oldest incomplete READ or atomic, and it keeps the timer armed
       and the replay entry alive.
     - Not yet covered: the top-level bench and ``gdr_read_atomic`` are not
       built. Needs a two-engine test that drops an atomic response and a
       last READ response.
   * - DR-02
     - A HEAD is dropped for lack of miss entries and its TAIL then finds
       an entry and commits, so an unplaced packet is acknowledged. Or the
       HEAD parks and the TAIL is dropped, leaking cells.
     - high
     - The packet is accepted or dropped once, at its HEAD. The HEAD
       reserves the TAIL's pending entry, a dropped HEAD marks its packet so
       the TAIL is discarded, the TAIL commits only with its HEAD's verdict,
       and the slot is pinned from HEAD to TAIL.
     - Not yet covered: the context-cache bench is not written. Needs the
       cache bench and a top-level test with the miss entries and pending
       pool held full.
   * - DR-03
     - A retransmission of PSN 100 waits 800 cycles for its WQE and payload
       while the original 100 arrives and is acknowledged, and the
       retransmission still goes out.
     - high
     - A confirm operation in pipeline B discards a retransmission whose
       PSN has been acknowledged or marked since it was chosen.
     - Not yet covered: ``gdr_retx`` is not built. Needs a reorder test
       that checks on every transmitted frame that no acknowledged packet
       is sent again.
   * - DR-04
     - Back-to-back SEND messages find only one receive WQE loaded, so the
       second is dropped and nothing reports the hole until a timeout. One
       loss in a SEND stream costs about 56 packets.
     - high
     - Four receive WQEs per QP are prefetched into a shared buffer, a SEND
       finds its WQE by send sequence number, an in-order SEND whose WQE is
       being fetched waits, message ends take pooled records, out-of-order
       READ and atomic requests are held, and any valid packet still
       dropped gets a selective NAK.
     - Not yet covered: the receive WQE prefetch is not built. Needs a SEND
       stream with loss and a back-to-back SEND test against the recovery
       target.
   * - DR-05
     - The error state lives in CFG, which only fills write, so a QP that
       pipeline B puts in error keeps placing packets in pipeline A, and
       the reverse. Eviction loses the state.
     - high
     - Each pipeline keeps an error bit in its own bank, an error event
       carries it to the other pipeline, and both bits are written back.
     - Not yet covered: the top-level bench is not built. Needs a QP moved
       to error from each side with traffic both ways and an eviction in
       between.
   * - DR-06
     - A timer expiry and the ACK that fills the hole meet in one cycle. The
       expiry does nothing, so the entry is neither freed nor re-inserted,
       the QP later hangs and the pool leaks.
     - high
     - Only the expiry frees or re-inserts a timer entry. ACKs and sends
       only write the deadline, or that nothing is outstanding, into REQ.
     - Not yet covered: ``gdr_timer_wheel`` is not built. Needs a directed
       test of the same-cycle case and a pool count at the end of every
       test.
   * - DR-07
     - A 1 MB WRITE at 1 KB MTU runs past 256 packets, so the message-start
       ring no longer holds the message's start and a hole at PSN 1150
       cannot be given its offset.
     - high
     - REQ keeps the start PSN and WQE index of the oldest unacknowledged
       PSN's WQE.
     - Not yet covered: ``gdr_retx`` is not built. Needs a loss inside a
       message longer than the window, with the data checked in memory.
   * - DR-08
     - Every 4 KB packet of a sequential stream touches a new 4 KB page,
       and a blocking 400-cycle page-table read limits transmit to about 10
       bytes a cycle against 46.9.
     - high
     - Translation misses are non-blocking with eight page-table reads in
       flight, and the transmit side translates ahead of its payload reads.
     - Not yet covered: the top-level bench is not built. Needs a
       throughput test with 4 KB pages and first-touch misses.
   * - DR-09
     - HEAD and TAIL of every packet at the parser's rate fill a pipeline
       completely, and a stream of small ACKs starves the timers and the
       scheduler in pipeline B.
     - high
     - Packets of up to three beats give one combined event, and one issue
       slot in four of each pipeline is kept for other clients.
     - Not yet covered: the top-level bench is not built. Needs a
       small-packet flood that measures pipeline occupancy and checks that
       timers and sends progress.
   * - DR-10
     - CFG read by both pipelines needs two read ports, fills and
       write-backs need a third, and banked one-port macros collide on a
       read and a write in one cycle.
     - medium
     - CFG is kept twice, fills and write-backs take issue slots in the
       pipeline that owns each bank, and one-read, one-write arrays are
       built so that a read and a write never collide.
     - Not yet covered: the macro mapping of the RAM wrappers and the
       synthesis run do not exist yet. Needs a RAM-wrapper test and the
       synthesis run.
   * - DR-11
     - A READ of 16 MTUs that loses one response re-requests everything
       after it, about 8.5 responses per loss, and a 1 MB READ falls to 89%
       goodput.
     - high
     - Each outstanding-request entry keeps a bitmap of response indices,
       responses are placed in any order, only missing ranges are
       re-requested, and a READ over 256 MTUs is split.
     - Not yet covered: ``gdr_retx`` and ``gdr_read_atomic`` are not built.
       Needs a READ stream with loss against the recovery target.
   * - DR-12
     - A WRITE to address X at PSN 10 is placed and its writes still wait
       for their responses when a READ of X at PSN 11 runs. The READ's
       memory read, on another AXI ID, returns the old data. A completion
       or an atomic can overtake a WRITE the same way.
     - high
     - Every placed packet gets a placement ticket in pipeline A order. A
       completion, a READ response's reads and an atomic's read wait until
       every earlier ticket has its write responses. ACKs do not wait.
     - Not yet covered: the top-level bench is not built. Needs a WRITE
       followed by a READ, an atomic and a SEND completion on the same
       buffer, with a memory model that delays write responses.
   * - DR-13
     - A READ at PSN 12 arrives ahead of 10 and 11 and is marked and held.
       Its duplicate, still ahead of the expected PSN, is executed at once,
       before the WRITEs at 10 and 11 land, and the held copy runs again
       later, so the READ is answered twice and once with stale data.
     - high
     - A duplicate of a READ or atomic that is marked but still ahead of
       the expected PSN is only acknowledged. Only duplicates older than
       the expected PSN are executed again (READ) or answered from the
       replay cache (atomic).
     - Not yet covered: ``gdr_read_atomic`` is not built and the protocol
       model has not been run. Needs a reorder test that duplicates a held
       READ.
   * - DR-14
     - Eight out-of-order SEND message ends of one QP take its eight
       message-end records. The missing message end at the expected PSN
       then finds no record, gets a selective NAK, is resent and refused
       again until the retry limit. READ response entries fail the same
       way.
     - high
     - One message-end record, one READ response entry and one atomic
       replay entry are kept for packets at the expected PSN. Out-of-order
       packets take an entry only while two are free, and the per-QP limit
       binds only out-of-order message ends.
     - Not yet covered: the message-end pool is not built and the protocol
       model has not been run. Needs a test that holds every record with
       out-of-order message ends and then delivers the missing packet.
   * - DR-15
     - A READ response is lost while 255 later PSNs are outstanding. A
       re-request needs a new PSN, but the READ holds the oldest
       unacknowledged PSN and the window is closed, so no PSN can be
       assigned and the QP deadlocks.
     - high
     - A lost READ response is re-requested under the original READ's PSN,
       with the missing range and its start offset in the READ request's
       ``offset`` field. The responder executes it as a duplicate READ.
     - Not yet covered: ``gdr_retx`` and ``gdr_read_atomic`` are not built
       and the protocol model has not been run. Needs a full window behind
       a READ whose middle response is dropped.
   * - DR-16
     - QPs that send one atomic and then go idle keep their replay entries,
       because only a later request of the same QP frees them. Once the
       cache is full, every other atomic is refused.
     - medium
     - Partial. An atomic that finds the cache full gets a
       receiver-not-ready NAK and the requester retries on its timeout, so
       nothing is corrupted. Entries of idle QPs are still released only by
       a later request of theirs. No release rule has been settled, and the
       case is listed as a known issue.
     - Not yet covered: ``gdr_read_atomic`` is not built, and the known
       issue remains open.
   * - DR-17
     - Four busy QPs that map to one set stay in the scheduler's ready set
       and keep all four ways pinned for ever. A packet for a fifth QP of
       that set waits in its pending list for ever, and the pending pool
       fills behind it.
     - high
     - A miss that finds every way of its set pinned asks the scheduler to
       remove one ready QP of that set after its current packet. The pin is
       released, the miss is served in bounded time, and the removed QP is
       reloaded later.
     - Not yet covered: the scheduler's eviction answer and the context
       pipeline model have not been run. Needs a test with five busy QPs in
       one set.
