Protocol models
===============

Two Murphi models check the retransmission protocol and the context pipeline
at the smallest sizes at which requests collide. They were written from the
architecture before the RTL of ``gdr_retx``, ``gdr_rsp_seq``,
``gdr_read_atomic``, ``gdr_timer_wheel`` and ``gdr_ctx_cache``, and every rule
they forced is listed below so that you can hold the RTL and the reference
model to it.

You run both with ``make model``. For each ``dv/rumur/*.m`` it generates the
verifier with ``rumur --output build/rumur/X.c X.m``, compiles it with
``cc -O2 -mcx16 -o build/rumur/X build/rumur/X.c -lpthread`` and runs it under
``timeout 300``. A model passes when the verifier reports no error, which
includes every ``cover`` being hit, every ``liveness`` property holding and no
deadlock (the default stuttering check). The target runs outside CI and needs
the Debian package ``rumur``.

Each model has a block of rule switches at the top, all ``true``. Setting one
to ``false`` brings back the rule as the plan first stated it, and the
verifier then prints the counterexample listed in the tables below.

Retransmission protocol (``gdr_retx_protocol.m``)
-------------------------------------------------

The model holds one requester QP and one responder QP joined by a link in each
direction. Four messages are sent in work-request order: a READ of two
response packets, two fetch-and-add atomics and a WRITE with immediate. Each
takes one PSN, starting at PSN 6, so the third wraps to PSN 0. Requests, ACKs and
NAKs carry only the 3-bit wire PSN, and every packet also carries its true
sequence index as a ghost field, so that each classification made with modular
arithmetic is checked against the truth.

The requester follows the plan: cumulative ACK, SACK marks in a bitmap
borrowed from a one-entry pool, a cursor that retransmits each hole once per
recovery round, the confirm step before a retransmission leaves, sequence and
selective NAKs, the go-back fallback when its pool is empty, and a timer entry
that only the expiry frees or re-inserts. The responder classifies against
ePSN, marks out-of-order packets in a bitmap from its own one-entry pool, holds
out-of-order READ and atomic requests until ePSN passes them, and executes
duplicate READs. Its atomics go through the QP's replay records. A dispatched
atomic holds a responder entry and writes its PSN into record ``k mod
RECORDS``, and a separate atomic-done rule writes the result, frees the entry
and queues the response. A duplicate atomic older than ePSN is answered from
a done record, dropped on an undone one and dropped as stale when no record
holds its PSN. A request clears the records behind the oldest unacknowledged
PSN it carries when that PSN is not after ePSN and within a window of the
request's own. The model has one record, so the second atomic reuses the
record of the first, and the requester sends the second atomic only once the
first one's response is complete. With one record, taking record ``k mod
RECORDS`` and taking the record of the oldest PSN are the same rule.

.. list-table:: Sizes
   :header-rows: 1

   * - Quantity
     - Value
   * - PSN width, window
     - 3 bits (8 values, half space 4), 2 packets
   * - Messages
     - READ (2 responses), two atomics, WRITE with immediate, PSNs 6, 7, 0
       and 1
   * - Request link, response link
     - 2 packets in any order, 1 packet
   * - Link faults
     - 1 loss or duplication in a run
   * - Bitmap pools
     - 1 entry on each side
   * - Responder entries (READ responses and held requests)
     - 1 or 2, by configuration
   * - Message-end records, replay records
     - 1 each
   * - Retry limit
     - 3

Four start states cover the pool configurations: one responder entry with
free bitmap pools, two entries with free pools, two entries with the
responder's bitmap held by another QP for the whole run, and two entries with
the requester's bitmap held the same way. A run restarts the connection once
every message has completed, or once a QP in error has drained, so no state is
final.

The checked properties are:

- Every message lands exactly once. The WRITE commits once, the atomic
  executes once and the responder writes one receive completion.
- Requester completions follow work-request order, and a WRITE completes only
  after it landed.
- No packet outside the window is accepted. Every new or duplicate
  classification must name the PSN that the ghost index names.
- No acknowledged packet is sent again, asserted on every request that leaves.
- A duplicate atomic gets the first result, a done record holds its atomic's
  first result, and a record is cleared or reused only once the requester
  holds that result. A duplicate dropped as stale is one whose result the
  requester already holds.
- Marks stay inside the window, bitmaps return to their pools when no hole is
  left, every QP with data outstanding holds a timer entry, and responder
  entries and the message-end record are held only while their request waits
  for ePSN or sends its responses.
- The retry limit is never reached within the fault budget.
- From every state all messages can still complete, or the QP is in error
  (``liveness``).

The model leaves out these parts of the plan:

- More than one QP. Contention for the bitmap pools is modeled by another QP
  that holds a pool for the whole run.
- Messages of more than one packet, the message-start ring and the offset
  computation of the cursor.
- The outstanding-request table, READ splitting and tag generations. There is
  one READ and its responses are matched by tag.
- ACK coalescing and CNPs. Every request is a message end, so every accepted
  or duplicate request is acknowledged.
- Stale ACKs. The response link holds one packet, so responses arrive in
  order. A link of two packets in each direction did not finish in five
  minutes.
- A READ held out of order. The READ is the first message, as the closed
  window case below requires, so only the atomic is ever held.
- A record that survives a PSN wrap. With four messages in eight PSNs no
  PSN is reused within a run, so the clearing by ``oldest_psn`` is checked
  only for its safety (a record is never cleared too early), not for the
  wrap it prevents.
- Bad CRCs, the error flush and the timer wheel's slots. The timer fires only
  when the connection has gone quiet, plus once in a run while an ACK is on its
  way back, which is the case of a timeout meeting the ACK that fills the hole.

Context pipeline (``gdr_ctx_pipeline.m``)
-----------------------------------------

The model is cycle by cycle. One rule is one clock edge, at which pipelines A
and B each take at most one event, and the stages, the tag array, the miss
entry and the pending lists all move together. Each pipeline has a read stage
and a write stage, and the read stage forwards the value that the write stage
writes in the same cycle. The context of each QP is a counter per bank, RSP
for pipeline A and REQ for pipeline B, that every event increments. Each
event carries the count at which it was accepted, and the write stage asserts
that it applies the events of one QP and one pipeline in that order, each
exactly once.

QP 0 is a sender that always has work and stays in the scheduler's ready set.
QP 1 only receives. Both share the one way of the one set. Pipeline A takes
HEAD, TAIL and combined events from the parser, and pipeline B takes ACKs, send
operations from the ready set and the sender's wake event. Memory answers
between clock edges, after any number of cycles. A fill or a write-back read
uses the issue slots of both pipelines in its cycle.

.. list-table:: Sizes
   :header-rows: 1

   * - Quantity
     - Value
   * - Sets, ways, QPs
     - 1, 1, 2
   * - Miss entries, pending pool
     - 1, 3 entries
   * - Pipeline stages
     - 2 in each pipeline (read, write)
   * - Posted write-backs
     - 1
   * - Parser packets, ACKs
     - 3, 2 in a run (send operations unbounded)
   * - Context counters
     - modulo 2

The checked properties are:

- The value in the cache, the posted write-back or memory, whichever holds the
  QP, equals the number of its events applied. No update is lost or doubled.
- Events of one QP and one pipeline are applied in arrival order.
- An event is issued only for the QP that owns the way, and the way stays with
  it while it is pinned.
- A packet is accepted or dropped once, at its HEAD. The TAIL of an accepted
  HEAD always finds its reserved entry, and the TAIL of a dropped HEAD never
  enters a pipeline.
- The pending pool never overflows, and entries are held only by a QP with a
  miss entry or by a reserved TAIL.
- From every state the miss is served and the sender returns to the ready set
  (``liveness``).

The model leaves out the CFG bank and its copy, four ways and LRU choice,
more than one miss entry, the one-in-four issue-slot reservation (the model
lets any client take any cycle), the TAIL verdict of a bad CRC, error events,
timer expiries and retransmission operations (the ACK and the send stand for
the other clients of pipeline B), and pipelines deeper than two stages. The
RTL must forward from every stage between its read and its write.

Results
-------

The figures below are from the last run of each model with the commands of
``make model``, on a machine shared with other builds and heavily loaded, so
the times are longer than the models need.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``gdr_retx_protocol``
     - 741,569
     - 2,700,271
     - 153 s
     - no error, all covers hit
   * - ``gdr_ctx_pipeline``
     - 630,077
     - 3,357,907
     - 26 s
     - no error, all covers hit

Rules decided by the models
---------------------------

The plan left these points open. Each is now a rule of the specification.

Retransmission and responder:

#. A READ or atomic response acknowledges every PSN before its request,
   because the responder executes requests only at ePSN. The requester moves
   its cumulative PSN past the request's PSN on the first response.
#. A duplicate of a READ or atomic that is held (marked and still ahead of
   ePSN) is only re-acknowledged. Only a duplicate older than ePSN is executed
   again (READ) or answered from its replay record (atomic).
#. A lost READ response is re-requested under the READ's own PSN, with the
   first missing offset and the length of the missing range in the header.
   The responder executes it as a duplicate READ. A re-request never takes a
   new PSN.
#. One entry of each pooled resource (message-end records, responder entries)
   is kept for the packet at ePSN and for duplicate READs older than ePSN. A
   packet ahead of ePSN never takes the last entry and is answered with a
   selective NAK instead.
#. A held atomic occupies a responder entry, like a held READ, and an atomic
   at ePSN needs one for its DMA. A duplicate READ that finds no free entry is
   dropped and counted, and the requester's timeout re-requests it.
#. A selective NAK resends its PSN at most once per recovery round. A second
   NAK for the same PSN in the same round waits for the timeout. A PSN that
   a round already covers (before the cursor or the round's end) is not
   resent for a NAK, and the requester remembers only the last PSN it
   resent for one, until a timeout or go-back starts a round or the
   cumulative PSN passes it.
#. While its bitmap pool is empty, the responder sends one sequence NAK per
   ePSN. Later out-of-order packets are dropped silently until ePSN moves.
#. While its bitmap pool is empty, the requester goes back to the cumulative
   PSN once per cumulative PSN, on the first ACK that reports a packet above
   it.
#. A SACK mark on a READ or atomic PSN means the request is held by the
   responder. The requester does not resend it while the mark stands, and it
   stays unacknowledged until its response is complete.
#. A timeout round starts at the oldest unacknowledged PSN and resends every
   PSN up to the next PSN that is neither acknowledged nor marked at or above
   the cumulative PSN. An incomplete READ or atomic below the cumulative PSN
   is re-requested.
#. Every forward move of the oldest unacknowledged PSN, whether by an ACK or
   by a response, writes the deadline into the context, or "nothing
   outstanding" when it reaches the next PSN, and clears the retry count.
#. An ACK's PSN is taken as ahead of the cumulative PSN when it is less than
   half the PSN space ahead, and as stale otherwise. A stale ACK still
   delivers its SACK marks. The model implements this rule but, with responses
   kept in order, never reaches a stale ACK.
#. A duplicate atomic older than ePSN that finds no record holding its PSN is
   dropped without an answer. A record is cleared only after the requester
   has the result, which the requester's oldest unacknowledged PSN proves, and
   reused only after the requester has completed the atomic, because it keeps
   atomics at most as many apart as there are records.
#. A duplicate atomic that finds its record not yet done is dropped. Running
   it again would execute the atomic twice, and the first execution's
   response is still to come.
#. The replay records live in the QP's context line, so the record of the
   last atomic of a connection outlives the traffic without holding space
   that another QP needs.
#. Every drop that only a timeout recovers costs one retry. Besides a loss and
   a premature timeout, this includes a packet refused ahead of ePSN whose one
   selective resend also arrives ahead of ePSN, and an out-of-order packet
   dropped while a bitmap pool is empty. At the model's sizes one loss, one
   premature timeout and one such refusal exhaust a retry limit of 2, and a
   limit of 3 is never reached, so the model checks 3. Software must set the
   limit with these drops in mind.

Context pipeline:

#. The pending pool serves pipeline A before pipeline B in one cycle, and B
   sees the entries that A took. Two allocations checked against the same
   free count overflow the pool.
#. A send operation from the ready set is issued only while its QP has no
   miss entry. While the QP's pending list replays, the scheduler waits.
#. When a miss finds every way pinned and a holder is pinned by the ready set,
   that holder leaves the ready set after its current packet and is marked for
   reload. Its wake event waits until the miss that displaced it has taken the
   way, then misses and refills like any other event.
#. A HEAD that goes to a pending list reserves a second entry for its TAIL. The
   way stays pinned from the HEAD until the TAIL has left pipeline A, including
   while the TAIL's reservation is held.
#. A combined event or an ACK needs one pending entry and is dropped and
   counted without it. A doorbell or wake event waits instead.
#. A fill of a QP waits until a posted write-back of the same QP has its write
   response. With one posted write-back the model cannot break this rule, so
   no counterexample exists for it at this size.

Counterexamples and directed tests
----------------------------------

Each counterexample below was found by the models, and the rule that removes
it is listed above. Each becomes a directed test in ``dv/top`` under the name
given. The switch column names the rule switch that brings it back.

.. list-table:: Retransmission protocol
   :header-rows: 1

   * - Test
     - Failing case and what the test checks
     - Switch
     - Status
   * - ``retx_lost_ack_after_read_responses``
     - The ACK covering a READ and an atomic is lost while both responses
       arrive. The timeout round finds nothing to resend, nothing asks for an
       ACK, and the retry limit moves the QP to error. Drop that ACK and check
       that the QP completes without error.
     - ``RESPONSE_ACKS_EARLIER_PSNS``
     - Requester side passes in the retransmission unit testbench, two-engine
       test not built yet
   * - ``rsp_sel_nak_storm_msg_end``
     - A message end behind a hole cannot get a record, and every resend of it
       draws another selective NAK, so the link never goes quiet. Hold the
       last record and check that each PSN is resent at most once before the
       timeout.
     - ``SEL_NAK_ONCE_PER_ROUND``
     - Requester side passes in the retransmission unit testbench
       (``retx_sel_nak_once``), two-engine test not built yet
   * - ``retx_confirm_drops_answered_atomic``
     - An atomic refused for lack of an entry is queued for resending, then a
       duplicate of it executes and its response arrives before the
       retransmission leaves. Check that the confirm step discards it.
     - ``CONFIRM_RETRANSMISSION``
     - WRITE form passes in the retransmission unit testbench, atomic form not built yet
   * - ``rsp_held_atomic_duplicate``
     - An atomic held behind a missing READ arrives again (go-back with an
       empty requester pool) and executes before ePSN reaches it, then again
       when ePSN passes. Check one execution and one result.
     - ``HELD_DUPLICATE_ACK_ONLY``
     - not built yet
   * - ``read_resp_loss_closed_window``
     - With the READ as the oldest unacknowledged PSN and the window full, a
       READ response is lost and a re-request under a new PSN can never leave.
       Check that the re-request carries the READ's PSN and offset 1.
     - ``REREQUEST_UNDER_READ_PSN``
     - not built yet
   * - ``rsp_atomic_record_reuse``
     - The requester sends the second atomic while the first one's response
       is lost. The second takes the only record, and the duplicate of the
       first finds no record and is dropped, so the requester never gets its
       result. Check that the requester holds the second atomic back until
       the first is complete, and that the duplicate is answered.
     - ``KEEP_ATOMICS_APART``
     - not built yet
   * - ``rsp_atomic_duplicate_while_executing``
     - A duplicate of an atomic arrives while the atomic's memory access is
       still on AXI and is executed again. Check that the duplicate is
       dropped and the atomic runs once.
     - ``DROP_UNDONE_DUPLICATE``
     - not built yet
   * - ``rsp_read_at_epsn_behind_held_atomic``
     - With one responder entry, an atomic overtakes its READ and takes the
       entry, so the READ at ePSN is refused for ever. Check that the atomic
       is NAKed instead and both complete.
     - ``RESERVE_ENTRY_FOR_EPSN``
     - not built yet

.. list-table:: Context pipeline
   :header-rows: 1

   * - Test
     - Failing case and what the test checks
     - Switch
     - Status
   * - ``ctx_pool_alloc_both_pipelines``
     - With two pending entries free, a HEAD of a missing QP in pipeline A and
       its wake event in pipeline B arrive in one cycle and both allocate.
       Check that the pool never exceeds its size and the later client waits
       or drops.
     - none (fixed in the model)
     - passes in the context cache testbench
   * - ``ctx_send_behind_replaying_list``
     - A QP re-enters the ready set while an ACK of its own still waits in its
       replaying list, and a send overtakes it in pipeline B. Check per-QP
       order in pipeline B across a refill.
     - ``SEND_WAITS_FOR_LIST``
     - passes in the context cache testbench
   * - ``ctx_ready_set_pin_starves_miss``
     - A sender that always has work stays in the ready set and pins the only
       way, so another QP's miss waits for ever. Fill every way of a set with
       busy senders and check that a fifth QP's miss is served in bounded
       time.
     - ``READY_SET_YIELDS``
     - passes in the context cache testbench
   * - ``ctx_tail_finds_pool_full``
     - A HEAD parks in a pending list and its TAIL finds the pool full, so an
       accepted packet loses its TAIL. Hold the pool one entry from full and
       check that every accepted HEAD commits its TAIL.
     - ``RESERVE_TAIL_ENTRY``
     - passes in the context cache testbench
   * - ``ctx_back_to_back_same_qp``
     - Two events of one QP in consecutive cycles without forwarding lose an
       update. Check the context after back-to-back packets of one QP.
     - ``FORWARD_IN_PIPELINE``
     - passes in the context cache testbench
