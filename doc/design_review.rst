============================
Geldrop-RDMA Design Review
============================

The plan of the engine was reviewed against the requirements before any
design work, by working concrete cases through it: operations that meet on
the same state, full queues, and errors and resets in mid-operation. Its
latency and throughput budgets were recomputed. Each finding below is a
fault shown by a failing case, and each was fixed in the plan before the
RTL was written. A second review of the corrected plan found DR-12 to DR-17,
a review of the READ and atomic responder's plan found DR-18 to DR-22, and a
review of the amended READ and replay rules of the specification, by a
reviewer who read only the requirements and the specification, found DR-23
to DR-30. A review of the parts that none of these covered (the responder's
follow-up advance, the requester's bitmap stages, the rate limiter, the READ
and atomic paths at both ends, the receive queue, the message-end records,
the RNR wait and the failed context fill), by a reviewer who read only the
requirements, the specification, the architecture and the protocol models,
found DR-31 to DR-44. It showed no fault in the requester's bitmap stages,
and most of its findings are still open. A second review of the same
parts, by a reviewer who read only the specification, the architecture and
the top level's ports, found DR-45 to DR-51. It also showed no fault in the
requester's bitmap stages or in the follow-up advance beyond DR-37 and DR-44.

The findings came from reading the plan and the requirements only, and
nothing was run to find them. The last column names the testbench that now
covers each finding, or says why none does yet. Where it names a unit
testbench, that bench drives one unit against models of its neighbours and
shows the failing case there. The two-engine test that each finding also
needs is still to come where the row names none. The unit benches named below all ended with no
failed check in their last run (``make test`` at seed 1). The fixes are part
of *Geldrop-RDMA Interface Specification* and *Geldrop-RDMA Architecture*.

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
     - ``atomic_loss`` and ``read_loss``, two-engine tests. ``atomic_loss``
       drops an atomic response, whose retransmission must be answered from
       the replay record with memory showing one execution, and
       ``read_loss`` drops the last response of a READ. Both tests pass on
       this version (seed 1, CI form).
   * - DR-02
     - A HEAD is dropped for lack of miss entries and its TAIL then finds
       an entry and commits, so an unplaced packet is acknowledged. Or the
       HEAD parks and the TAIL is dropped, leaking cells.
     - high
     - The packet is accepted or dropped once, at its HEAD. The HEAD
       reserves the TAIL's pending entry, a dropped HEAD marks its packet so
       the TAIL is discarded, the TAIL commits only with its HEAD's verdict,
       and the slot is pinned from HEAD to TAIL.
     - ``tb_ctx_cache``, a unit bench. It holds the miss entries full with
       a 400-cycle memory and the pending pool full with eight QPs in one
       set, and checks that every packet runs with its TAIL or is dropped
       whole at its HEAD and that no TAIL runs without its HEAD. Its
       ``ctx_tail_finds_pool_full`` case parks a HEAD, fills the pool and
       checks that the TAIL commits. The two-engine ``parked_packets`` test
       also passes: it keeps the miss entries busy with many uncached QPs
       (167 HEADs dropped for busy miss entries on seed 1) and every message
       still completes once, in order, through retransmission.
   * - DR-03
     - A retransmission of PSN 100 waits 800 cycles for its WQE and payload
       while the original 100 arrives and is acknowledged, and the
       retransmission still goes out.
     - high
     - A confirm operation in pipeline B discards a retransmission whose
       PSN has been acknowledged or marked since it was chosen.
     - ``tb_retx``, a unit bench. ACKs arrive while go-back
       retransmissions wait for their confirm, and each confirm is checked
       against the requester model at the moment it executes. Its
       ``retx_confirm_drops_answered_atomic`` case, in WRITE form, puts the
       ACK and the confirm in consecutive cycles. The two-engine
       ``write_stress`` test also passes with drops, duplicates, reordering
       and corruption on the link, and its bench checks every transmitted
       data frame against the ACKs that engine had already received. The
       two-engine ``sack_timeout_ack`` test passes as well. It holds the
       ACK that fills a hole until the QP's timeout has chosen its
       retransmissions, and the same check applies to every frame that
       leaves after that ACK.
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
     - Partly, by ``recv_queue`` and ``recv_send``, unit benches. Four
       WQEs are fetched at the doorbell and one more as each SEND commits.
       A SEND that arrives while its WQE is read waits in a packet lane
       with the later packets of its QP and is handled when the WQE
       arrives, without a NAK (``recv_send``, back-to-back and twelve-SEND
       cases). Needs a two-engine SEND stream with loss against the
       recovery target.
   * - DR-05
     - The error state lives in CFG, which only fills write, so a QP that
       pipeline B puts in error keeps placing packets in pipeline A, and
       the reverse. Eviction loses the state.
     - high
     - Each pipeline keeps an error bit in its own bank, an error event
       carries it to the other pipeline, and both bits are written back.
     - Not yet covered. Needs a QP moved to error from each side with
       traffic both ways and an eviction in between.
   * - DR-06
     - A timer expiry and the ACK that fills the hole meet in one cycle. The
       expiry does nothing, so the entry is neither freed nor re-inserted,
       the QP later hangs and the pool leaks.
     - high
     - Only the expiry frees or re-inserts a timer entry. ACKs and sends
       only write the deadline, or that nothing is outstanding, into REQ.
     - ``tb_retx`` and ``tb_timer_wheel``, unit benches. ``tb_retx`` runs
       the expiry and the ACK that fills the hole in consecutive cycles of
       pipeline B, in both orders, and checks that every expiry frees or
       re-inserts its entry exactly once. ``tb_timer_wheel`` checks that
       every entry returns to the pool after each phase. The two-engine
       ``sack_timeout_ack`` test passes. It presents the filling ACK and
       the expiry to the context cache in the same cycle (three times) and
       one or two cycles apart in both orders, and checks at the end that
       all 4,096 timer entries of each engine are free.
   * - DR-07
     - A 1 MB WRITE at 1 KB MTU runs past 256 packets, so the message-start
       ring no longer holds the message's start and a hole at PSN 1150
       cannot be given its offset.
     - high
     - REQ keeps the start PSN and WQE index of the oldest unacknowledged
       PSN's WQE.
     - Partly, by ``tb_retx``, a unit bench. It completes messages of up
       to 700 packets at 1 KB MTU in order through the completion walker,
       also across the PSN wrap, and checks the WQE index and offset of
       every retransmission job. Its retransmissions all fall in short
       messages. The two-engine ``sack_wrap`` test drops packets 270 and
       290 of a 300-packet message at 1 KB MTU, and the message completes
       with every byte checked in memory and no timeout. The test passes on
       this version (seed 1, CI form).
   * - DR-08
     - Every 4 KB packet of a sequential stream touches a new 4 KB page,
       and a blocking 400-cycle page-table read limits transmit to about 10
       bytes a cycle against 46.9.
     - high
     - Translation misses are non-blocking with eight page-table reads in
       flight, and the transmit side translates ahead of its payload reads.
     - ``tb_mem_protect``, a unit bench, checks that page-table reads
       reach eight in flight and streams new 4 KB pages on one client. The
       two-engine ``throughput`` test runs 4 KB pages with first-touch
       misses. With eight translations in flight on the transmit side it
       gave 39.4 bytes a cycle, and with 16 it gives 60.4 (``make test``
       at seed 1).
   * - DR-09
     - HEAD and TAIL of every packet at the parser's rate fill a pipeline
       completely, and a stream of small ACKs starves the timers and the
       scheduler in pipeline B.
     - high
     - Packets of up to three beats give one combined event. Each
       pipeline's issue stage counts the slots the parser takes while an
       eligible client waits and gives the next slot to the clients after
       three, and a client that cannot issue yet keeps one cycle in four
       idle.
     - ``ctx_parser_flood_share`` in ``tb_ctx_cache``, a unit case that
       fails on the earlier fixed reserved cycle and passes on this version,
       and ``throughput``, which floods engine 0 with one ACK per packet for
       256 small WRITEs, and there the other clients took 108 of 328
       contended slots (32.9%, ``make test`` at seed 1). A bound checker
       asserts the run limit in both pipelines.
   * - DR-10
     - CFG read by both pipelines needs two read ports, fills and
       write-backs need a third, and banked one-port macros collide on a
       read and a write in one cycle.
     - medium
     - CFG is kept twice, fills and write-backs take issue slots in the
       pipeline that owns each bank, and one-read, one-write arrays are
       built so that a read and a write never collide.
     - Partly, by ``tb_ram_macro``, a unit bench. It runs the RAM wrapper
       on the ASAP7 macro models with reads meeting writes of their own
       address. The synthesis run is not covered here.
   * - DR-11
     - A READ of 16 MTUs that loses one response re-requests everything
       after it, about 8.5 responses per loss, and a 1 MB READ falls to 89%
       goodput.
     - high
     - Each outstanding-request entry keeps a bitmap of response indices,
       responses are placed in any order, only missing ranges are
       re-requested, and a READ over 256 MTUs is split.
     - ``read_loss``, a two-engine test. It drops the first, middle and last
       response of a READ, two separate responses of one READ and a
       re-request, and runs a READ of 300 MTUs under random loss. The bench
       fails any re-request that asks again for a response the requester
       already had. ``read_basic`` checks that READs of 256 MTUs and one
       byte more take one and two requests. Both tests pass on this version
       (seed 1, CI form). The recovery target for READ streams is not
       measured.
   * - DR-12
     - A WRITE to address X at PSN 10 is placed and its writes still wait
       for their responses when a READ of X at PSN 11 runs. The READ's
       memory read, on another AXI ID, returns the old data. A completion
       or an atomic can overtake a WRITE the same way.
     - high
     - Every placed packet gets a placement ticket in pipeline A order. A
       completion, a READ response's reads and an atomic's read wait until
       every earlier ticket has its write responses. ACKs do not wait.
     - ``read_basic``, a two-engine test. Under one doorbell a WRITE is
       followed by a fetch-and-add and a READ of the same bytes, against a
       memory that answers writes after 400 cycles. The test passes on this
       version (seed 1, CI form). The SEND completion is not covered.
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
     - ``read_order``, a two-engine test. The link duplicates a READ held
       behind a lost WRITE to the same bytes, and the READ must return the
       WRITE's data. The test passes on this version (seed 1, CI form). The
       retransmission protocol model checks the rule (PM-04).
   * - DR-14
     - Eight out-of-order SEND message ends of one QP take its eight
       message-end records. The missing message end at the expected PSN
       then finds no record, gets a selective NAK, is resent and refused
       again until the retry limit. READ response entries fail the same
       way.
     - high
     - One READ response entry and one atomic replay entry are kept for
       packets at the expected PSN, and a message end at the expected PSN
       needs no record. Out-of-order packets take an entry or record only
       while two are free, and the per-QP limit binds only out-of-order
       message ends.
     - ``tb_rsp_seq``, a unit bench, for the message-end form: nine message
       ends behind a hole, and 256 from 32 QPs against the pool, with the
       hole then filled. ``send_msg_end``, a two-engine test, runs the same
       cases between two engines. It passes on this version (seed 1, CI
       form). ``read_order``, a two-engine test, holds READ response entries
       with 33 READs behind a lost one. It passes on this version (seed 1,
       CI form). The retransmission protocol model checks the rule for
       responder entries (PM-06).
   * - DR-15
     - A READ response is lost while 255 later PSNs are outstanding. A
       re-request needs a new PSN, but the READ holds the oldest
       unacknowledged PSN and the window is closed, so no PSN can be
       assigned and the QP deadlocks.
     - high
     - A lost READ response is re-requested under the original READ's PSN,
       with the missing range and its start offset in the READ request's
       ``offset`` field. The responder executes it as a duplicate READ.
     - ``read_order``, a two-engine test. A READ loses its second response
       while 300 WRITEs behind it close the window. The test passes on this
       version (seed 1, CI form). The retransmission protocol model checks
       the rule (PM-05).
   * - DR-16
     - QPs that send one atomic and then go idle keep their replay entries,
       because only a later request of the same QP frees them. Once the
       cache is full, every other atomic is refused.
     - medium
     - The shared replay cache is replaced by four replay records per QP in
       the REC part of its context line, cached in a context bank of their
       own. Atomic ``k`` of a QP uses record ``k mod 4``, and the requester
       keeps atomics at most four apart, so an idle QP holds no space that
       another QP needs and no atomic is refused for lack of an entry.
     - ``atomic_replay``, a two-engine test. 64 QPs run one atomic each and
       go idle, and another QP's atomics must then all complete. The test
       passes on this version (seed 1, CI form). The retransmission protocol
       model checks the record rules (PM-12, PM-13).
   * - DR-17
     - Four busy QPs that map to one set stay in the scheduler's ready set
       and keep all four ways pinned for ever. A packet for a fifth QP of
       that set waits in its pending list for ever, and the pending pool
       fills behind it.
     - high
     - A miss that finds every way of its set pinned asks the scheduler to
       remove one ready QP of that set after its current packet. The pin is
       released, the miss is served in bounded time, and the removed QP is
       reloaded later. A QP with no packet in flight sends one more first,
       waiting at most 4,096 cycles for it, because a QP just reloaded is
       still fetching its WQEs and five busy QPs of one set could otherwise
       take turns at the four ways without any of them sending. The cache
       asks for one QP at a time and retries the miss when the pin is
       released.
     - ``tb_ctx_cache``, a unit bench. Its
       ``ctx_ready_set_pin_starves_miss`` case pins every way of a set with
       four busy senders, checks that the cache asks for one to be released
       and that a fifth QP's miss is served in bounded time. Its
       ``ctx_slow_release_asks_once`` case releases the pin only after 300
       cycles and checks that the miss asks once and is served right after
       the release. The ``tb_send_sched`` case "eviction during the WQE
       fetch" names a QP whose WQE is still being fetched and checks that
       the QP sends it before its slot is flushed. The context
       pipeline model checks the rule too (PM-09). ``ready_set_pin``, a
       two-engine test, streams WRITEs of 4 KB on four requester QPs of one
       set and rings a fifth QP of the set, whose WRITE must land while the
       streams still run. It no longer hangs, but the fifth WRITE lands
       1,450 cycles before the streams end, short of the 2,000 the test
       asks, so it stays a known issue (reasons in
       ``dv/known_issues.txt``).

   * - DR-18
     - A re-request (or a link duplicate) of READ 100, held ahead of ePSN
       behind a lost WRITE 99 to the same address, is classed as a
       duplicate and run at once, so it returns data from before WRITE 99.
     - high
     - Only a duplicate older than ePSN is executed or replayed. A duplicate
       of a request still held ahead of ePSN is only re-acknowledged, and
       the held original answers every range (the rule of DR-13).
     - ``read_order``, a two-engine test. A READ is held behind a lost WRITE
       to the same bytes and is sent again twice before the WRITE is
       repaired, once duplicated by the link and once by the requester's
       timeout after the ACKs that mark it are lost. The READ must return
       the WRITE's data. The test passes on this version (seed 1, CI form).
       The retransmission protocol model checks the rule (PM-04).
   * - DR-19
     - Atomic k of QP 7 is executing when the slot is evicted. Its record is
       written back as not done, and the result lands in the slot's new
       QP's record or never lands, so one of the two QPs retries to error.
     - high
     - The result is written into the record by an atomic-done event of
       pipeline A, which misses and refills like any other event when the
       line has left the cache. The event writes the record only while it
       still holds the atomic's PSN.
     - Partly, by ``tb_ctx_cache``, a unit bench, which steps a replay
       record with every pipeline A operation and checks that REC arrives
       with its RSP across misses, evictions, fills and write-backs, and by
       ``atomic_replay``, a two-engine test. There, eight QPs of one
       responder cache set run atomics with every third response lost while
       the responder's memory stalls 30% of its handshakes, and memory must
       show one execution of each. That test passes on this version (seed 1,
       CI form). ``atomic_evict``, a two-engine test, shows the eviction
       itself. The responder's memory holds each atomic's write response for
       2,500 cycles, its response is lost, and WRITEs to eight other QPs of
       the set turn the set over meanwhile. Each of its three eviction
       rounds must find the line written back with the atomic's record valid
       and not done, count the resend as a duplicate and complete with one
       execution. The test passes on this version (seed 1, CI form).
   * - DR-20
     - A record left done long ago matches a new atomic with the same PSN
       after the 24-bit wrap, and a duplicate of the new atomic gets the old
       result.
     - medium
     - Records whose PSN is behind the oldest unacknowledged PSN that every
       request carries are cleared in pipeline A. They are then unique
       within the window.
     - Partly, by ``atomic_loss``, a two-engine test. Atomics at PSN
       0xFFFFFF and 0 lose the first response and duplicate the second. The
       test passes on this version (seed 1, CI form). A record left from
       2^24 PSNs earlier is out of reach of simulation. The protocol model
       checks that a record is never cleared before the requester holds its
       result.
   * - DR-21
     - READ 100 of 16 KB loses response 2, WRITE 101 then writes into the
       same range, and the re-request reads the new bytes, so the buffer
       mixes both.
     - medium
     - The specification states that a READ may observe WRITEs of its own
       QP that follow it unless the later WQE is fenced, and the reference
       model allows exactly that. The fence is already honoured by the
       scheduler.
     - ``read_order``, a two-engine test. A fenced WRITE or fetch-and-add
       over a READ whose first response is lost must leave the READ with the
       old data, and an unfenced one may give each byte the old or the new
       data. The reference model allows the new data only from later
       unfenced WRITEs and atomics of the READ's own QP. The test passes on
       this version (seed 1, CI form).
   * - DR-22
     - READs held ahead of a lost head READ fill all 32 response entries,
       and the head's retransmission finds none. When the requester gives
       up, the held entries stay for good.
     - high
     - One entry is kept for the request at ePSN (DR-14). A QP command that
       resets or errors the responder QP frees its held entries, and so does
       any other move of the QP to error. An entry with reads on AXI is
       freed after its last read response.
     - Partly, by ``tb_read_atomic``, a unit bench. It flushes a QP with a
       256 KB READ on AXI and four held READs behind it, and checks that the
       held entries leave at once, that at most the responses already queued
       leave afterwards, and that every entry and cell comes back after the
       last read response. ``tb_rsp_seq`` holds four READs of a QP, resets
       the QP by a command with no packet following and checks that the
       entries are freed. In ``read_error``, a two-engine test, 31 READs
       wait behind a lost one when a MODIFY resets the responder QP, and
       then every entry must read free and 8 READs behind a lost one on
       another QP, the most one QP may hold (DR-25), must be held with none
       refused. ``read_order`` runs 33 READs with the first lost. Both pass
       on this version (seed 1, CI form).
   * - DR-23
     - CAS A1 (PSN 100, tag 7) is answered and the link duplicates the
       response. The first copy completes A1, A2 (PSN 101) reuses tag 7, and
       the second copy is taken as A2's result. The READ form fills offset 0
       of a newer READ that reuses the tag.
     - high
     - The requester's tag carries the table entry and a generation number
       that changes each time the entry is reused, and a response whose tag
       names no outstanding request of that generation is stale and counted
       in RX_STALE. The base header's ``psn`` must match too. *READ* in the
       specification now says both.
     - ``tb_read_req``, a unit bench, drops responses of an old generation.
       In ``read_loss`` and ``atomic_loss``, two-engine tests, the link
       delivers a copy of a READ or atomic response 1,200 cycles late, while
       the next request of the QP is outstanding, and the newer request must
       keep its own data. Both tests pass on this version (seed 1, CI form).
   * - DR-24
     - An atomic is on AXI when its line is evicted, or its QP is
       destroyed. The text can be read as dropping the result, and then
       every resend finds its record not done and is dropped until the
       requester's retry limit.
     - high
     - The result reaches its record through a pipeline A event that
       misses and refills the line like any other event (DR-19). The
       response leaves together with the event, not after it, so a
       duplicate that arrives in between is dropped and asked again at the
       requester's next timeout. *Replay records* now says so.
     - Partly, by ``tb_rsp_seq``, a unit bench, which checks every record
       write of the execute stage against its model, including atomic-done
       events for records that were taken over meanwhile. The eviction case
       needs the DR-19 test, ``atomic_replay``, which must show one
       execution of each atomic whose slot is evicted while it is on AXI and
       whose response is lost. ``atomic_evict``, a two-engine test, runs
       both. Its eviction rounds pass (DR-19). Its last round issues
       DESTROY on the responder QP while a compare-and-swap is on AXI, and
       the test passes on this version (seed 1, CI form).
   * - DR-25
     - A peer loses WRITE p and sends READs p+1 to p+31, which are held in
       31 of the 32 response entries. The peer then reaches its retry limit
       without a NAK, or its software errors its QP. The local QP stays
       READY with no timer and holds the entries and a bitmap for good, and
       every other QP's out-of-order READ and duplicate READ is refused.
     - high
     - Fixed. A held entry ages in periods of 2^24 cycles, every move of
       its QP's ``epsn`` starts it again, and an entry held over the end of
       three periods puts its QP in error, which frees its entries. The
       out-of-order bitmap is freed with it. A QP also holds at most eight
       entries ahead of ``epsn``, and a later READ or atomic ahead of
       ``epsn`` gets a selective NAK, so during the hold periods the other
       QPs keep at least 23 entries. *Checks at HEAD* gives the limit. Four
       QPs that stop together can still hold 31 entries until their hold
       periods end.
     - ``tb_read_atomic``, a unit bench, with 2^13-cycle periods. It holds
       three READs of one QP that never moves and one of a QP whose
       releases keep coming, and checks that only the first QP is put in
       error, not before two periods. ``tb_rsp_seq``, a unit bench, sends
       twelve READs behind a hole of one QP and checks that eight are held
       and four refused and that the READ at ``epsn`` then runs and
       releases them. With four QPs at the limit it checks that the last
       entry is kept for a READ at ``epsn``. Its random traffic models the
       limit.
   * - DR-26
     - WRITE p is lost and CAS p+1 is held. A MODIFY to RESET frees the
       entry, a MODIFY to READY follows, and when p arrives ``epsn`` passes
       p+1 without running it. The requester's resend of p+1 finds no
       record and is dropped until its retry limit.
     - medium
     - After a MODIFY to RESET, software must write the whole line, REC
       included, and set the peer up again before READY. *Queue pair states
       and commands* says so.
     - Not applicable, a rule for software.
   * - DR-27
     - 32 READs of 1 MB share the port and each takes about 1.3 ms. The
       oldest unacknowledged PSN stays at the oldest READ, so no response
       restarts the deadline or clears ``retry_count``, and with a short
       ``timeout_ticks`` the QP reaches its retry limit with nothing lost.
     - medium
     - Every response of the QP restarts the deadline, and a whole response
       with good CRC and MAC of the request at ``oldest_psn`` also clears
       ``retry_count``.
     - ``read_progress``, a two-engine test. Two READs of 256 KB stream at
       line rate on a QP whose timeout is 2,048 cycles and whose retry limit
       is 1, with nothing lost, and must complete OK with no timeout. It
       passes on this version (seed 1, CI form). The retransmission bench
       case ``retx_read_progress_clears_retry`` checks the rule at the unit.
   * - DR-28
     - A done record's response is lost. A stale packet of the QP, dropped
       as outside the window, carries an ``oldest_psn`` after the record
       and clears it, so the requester's resend finds no record and is
       dropped until its retry limit.
     - medium
     - Only requests that pass steps 1 and 2 of the request checks, and
       whose ``oldest_psn`` is neither after ``epsn`` nor more than 255
       before their own PSN, clear records.
     - ``tb_rsp_seq``, a unit bench. Its requests carry an ``oldest_psn``
       up to 300 before their PSN, and its model of the clearing rule
       checks every record the execute stage writes.
   * - DR-29
     - A 256-MTU READ is streaming when a MODIFY changes the MTU, the peer
       address or ``remote_read``, or the line is evicted. Readers can build
       either a snapshot or a per-response read of CFG, and can disagree on
       whether an answer from a replay record needs a response entry.
     - medium
     - Each response entry captures the peer's header fields, the MTU and
       the domain when its request is accepted, after the rights check, and
       an answer from a record takes no response entry. *Replay records*
       states the entry rule.
     - ``tb_rsp_seq``, a unit bench, compares every request handed to the
       responder with the fields its model takes from the context at
       acceptance. A MODIFY during a READ is not tested.
   * - DR-30
     - DESTROY's write-back, the unchanged-line rule and MODIFY's "RSP and
       REQ are kept" leave out REC, and "freed after its last read response"
       leaves out an atomic's write response.
     - low
     - *Queue pair states and commands* now names REC beside RSP and REQ,
       and *Commit* names an atomic's write response.
     - Not applicable.
   * - DR-31
     - Following the MODIFY row of *Queue pair states and commands*, you move
       cached QP 7 to RESET, write its whole line again with ``epsn`` 4,900
       for a new connection and move it to READY. MODIFY reads only CFG of a
       cached line and keeps RSP, REQ and REC, so ``epsn`` stays at the old
       5,000. The peer's 100-packet WRITE at PSNs 4,900 to 4,999 is classed
       as duplicates older than ``epsn``, acknowledged up to 4,999 and never
       placed, and it completes OK at the peer. Other first PSNs make the
       connection fail instead, and the next write-back overwrites the line
       you wrote. With the old PSNs kept, the case of DR-26 comes back,
       because the cached bitmap and REC still hold the discarded CAS.
       *Context line* also forbids writing a line that may be cached, which
       is the step the MODIFY row asks for.
     - high
     - A MODIFY of a cached line whose CFG ``state`` is RESET now reads
       the whole line, as it does on a failed line. An eviction between the
       write and the MODIFY still writes the old line back, so the MODIFY
       row asks for a DESTROY before the write when the set may turn over.
     - ``qp_reuse``, a two-engine test. It moves a cached pair to RESET,
       writes both lines again with the old first PSN, moves them to READY
       and checks that the new 100-packet WRITE is placed with no duplicate
       counted. ``tb_ctx_cache`` has the unit case
       ``ctx_modify_out_of_reset``.
   * - DR-32
     - Receive WQEs 0 to 3 are fetched and SEND 0 commits at ``epsn``. Its
       completion waits about 400 cycles for the payload's write responses,
       and ``rq_consumer`` moves only when the written completion comes back
       as a ``PA_RWQE``. A request that puts the QP in error in that time
       (an access error, or the next packet after a MODIFY to ERROR) queues
       the receive flush from ``rq_consumer``, still 0. WQE 0 gets two
       entries, OK and then FLUSHED, so four WQEs give five entries. The late
       ``PA_RWQE`` then moves ``rq_consumer`` to 5, one past
       ``rq_producer``, so a WQE 4 posted later is never flushed, and it can
       free WQE 0's buffer entry a second time.
     - high
     - Open. The flush must start after the last SEND whose completion is
       already queued, counted at commit, and a ``PA_RWQE`` that returns for
       a flushed QP must neither move ``rq_consumer`` nor free an entry.
     - ``recv_flush_race``, a two-engine test. It moves the responder to
       ERROR as soon as the SEND's ACK leaves, posts a fifth receive WQE,
       and counts the entries of each WQE in host memory. It passes on this
       version (seed 1, CI form).
   * - DR-33
     - Sixteen QPs each post four receive WQEs, ring ``DB_RQ`` and then
       receive nothing. Their 64 fetched WQEs fill the shared buffer and
       keep it, also while their lines are evicted. A SEND to any other QP
       finds its WQE posted but not fetched, is dropped without a NAK and
       sets ``recv_wait``. No fetch can start, so no ``PA_RWQE`` ever sends
       the sequence NAK, and each resend is dropped the same way until the
       requester's retry limit moves its QP to error. With SEND traffic on
       more than 16 QPs the same happens in turn, because an entry freed by
       a completed SEND is taken again at once by the same QP's next fetch.
     - high
     - Fixed. While a fetch finds no free entry, the receive queue asks the
       owners of entries that no SEND has read, in turn, to give them back.
       A QP between messages gives back its WQEs after ``rq_consumer``, and
       the one at ``rq_consumer`` when it is the last. A SEND that finds its
       WQE given back starts the read and is answered by the sequence NAK
       of ``recv_wait``. The fetch queue is no longer part of pipeline A's
       execute ready, and a fetch without a place is left to the QP's next
       operation.
     - ``recv_idle_qps``, a two-engine test, with 16 idle QPs of four posted
       receive WQEs each and 24 SENDs on a 17th, and the idle-owner case of
       the ``recv_queue`` unit testbench.
   * - DR-34
     - A QP limited to 97 bytes a tick (one CNP with RL_CUT 1 and RL_STEP 0)
       sends a 4 KB packet that takes its level to -3,999, and its slot waits
       about 42 ticks on the pacing wheel, outside the ready set, where no
       pin holds it. With ``timeout_ticks`` 8 its packets are acknowledged
       and its timer expiry frees the timer entry while the slot still
       waits. Misses of four other QPs of its set then evict the line. The
       pacing release names the slot, which now holds another QP, so the
       QP, with WQEs left but nothing outstanding and no timer, is never
       sent again until its next doorbell. With packets still outstanding
       it is released only by its timer expiry, up to ``timeout_ticks``
       after a deadline that *Rate limiting* calls never late.
     - high
     - Open. A slot on the pacing wheel must stay pinned, given up through
       ``ctx_sched_evict_req`` like a ready-set pin and woken like the QP of
       DR-17, or the release must carry the QPN and refill an evicted line.
       A QP refused for want of an outstanding-request entry also waits
       outside the ready set, and the documents do not say how it returns
       after an eviction.
     - ``rate_evict``, a two-engine test. One CNP with RL_CUT 1 and RL_STEP
       0 limits a QP with ``timeout_ticks`` 8 to 97 bytes a tick, its 4 KB
       packets wait on the pacing wheel while four other QPs of its set
       miss, and every WQE must complete. It passes on this version (seed 1,
       CI form), after the ready-set and victim changes of DR-17.
   * - DR-35
     - QP 3 has a READ of 16 responses open with three placed, and its line
       has been evicted. Response 4 misses and the fill gets SLVERR. On the
       failed line, which reads RESET, a timer expiry frees timer entry 40,
       which QP 8 then takes, and the first operation that finds QP 3 in
       RESET kills its outstanding requests. You then issue MODIFY, which
       reads the line from host memory and, by *Commands on a failed line*,
       lets the QP run with it. REQ names timer entry 40 again, so QP 3 has
       no timer of its own. The READ is no longer open, so the walker passes
       it and its WQE completes OK with 13 responses missing. A READ with no
       response yet is never sent again instead, because its retransmission
       job is dropped as a READ WQE, and it times out to error. A held atomic
       of the responder side, or one whose done event met the failed line,
       keeps a record that is not done, so its resends are dropped until the
       peer's retry limit.
     - high
     - Fixed for the requester. *Context errors* settles that operations
       on a failed line must not free or kill what the host copy still
       names. The cache now gives pipeline B's execute stage the slot's
       failed bit (``ctx_exec_b_failed``), and ``gdr_retx_exec`` then puts
       the timer entry back on the wheel 256 ticks later instead of freeing
       it and leaves ``rdreq_kill`` low (``retx_failed_line_keeps_requests``
       in ``tb_retx``). The held atomic records of the responder side are
       not covered yet.
     - ``ctx_fill_read``, a two-engine test. A READ with 3 of 16 responses
       placed has its line evicted, its timer expiry meets a failed fill,
       and MODIFY brings the line back. The READ must complete, and an OK
       completion must have every byte. It passes on this version (seed 1,
       CI form).
   * - DR-36
     - Fills of QPs 5, 261, 517 and 773, all of one cache set, get DECERR
       before software reacts. CTX_ERR_QPN names QP 5 and MORE is set. A
       LOAD of a failed line is done at once with no error, so no register
       or command tells which other lines are failed, and their packets are
       dropped without a NAK. The four failed ways are never victims, so
       every miss of that set waits, keeping its pending entries. Once 128
       waiting HEADs of the set's QPs hold all 256, every HEAD, ACK and
       response of any QP that is not cached is dropped, and the engine
       serves only cached QPs.
     - high
     - Fixed. A received packet that misses in a set of four failed
       ways is dropped at HEAD and counted in CACHE_DROP_MISS, so the
       set takes no pending entry. A LOAD of a failed line ends with
       QP_CMD_STATUS.ERROR, so software finds the failed QPs behind MORE
       by a LOAD of each QP in use, while CTX_ERR_QPN keeps the first
       failed QP (*Context errors* in the interface specification).
     - ``ctx_fill_set``, a two-engine test. It fails the fills of QPs 5,
       261, 517 and 773, checks CTX_ERR_QPN and MORE, sends a 200-packet
       WRITE to a healthy QP of the set and requires the WRITEs to eight QPs
       of other sets to complete meanwhile. It passes on this version (seed
       1, CI and full form). ``tb_ctx_cache``
       has the unit case ``ctx_failed_set_drops_packets``, which also issues
       LOAD for each failed QP and requires the error.
   * - DR-37
     - QP 4 holds a bitmap after a hole at PSN 50, with 51 to 60 marked, and
       other QPs hold 31 of the 32 READ response entries. The resend of 50
       commits and is marked, like every packet of a QP that holds a bitmap,
       so RSP keeps ``epsn`` 50 until the ``PA_ADVANCE`` to 61 executes, at
       least seven cycles later. READ 61, a two-beat packet just behind, is
       classed out of order against the stale ``epsn`` and needs two free
       entries, so the request at the true ``epsn`` gets a selective NAK. A
       message end behind eight held ones is refused by the per-QP limit of
       eight in the same way. Those records need eight advances one after
       another, so its one resend can again arrive too early and then waits
       for the timeout, taking a retry.
     - medium
     - Open. A request of a QP that holds a bitmap should be classed
       against the target of its newest queued advance, or a packet at that
       target should get the reserve kept for ``epsn``.
     - None yet. Needs a hole filled with a READ and a message end right
       behind the resend while the entries and records are held.
   * - DR-38
     - A receive slot is used again only after its SEND's completion has
       waited for the payload's write responses (400 cycles), been written
       and come back as a ``PA_RWQE``, and the next WQE's read has returned
       (400 cycles), about 800 cycles in all. A single-packet 4 KB SEND takes
       89 cycles at 200 Gb/s, so one QP needs nine WQEs ahead to receive at
       line rate, and 35 with 1 KB messages. With four, a stream of 4 KB
       SENDs on one QP gets about 4 x 89 / 800, 45% of the port, and each
       SEND past the fourth is dropped and answered by a go-back that
       resends every PSN after it.
     - medium
     - Open. Freeing the slot and fetching the next WQE when the message
       commits, since the completion needs only the WQE index, cuts the
       turnaround to the 400-cycle read, which five WQEs cover at 4 KB.
     - None yet. Needs a single-QP stream of 4 KB SENDs with its goodput
       measured.
   * - DR-39
     - A READ WQE with ``len`` 0 is not forbidden by *Send WQE*, and
       *Messages and packets* answers a READ of ``len`` bytes with
       max(1, ceil(len / M)) responses, one empty response here. Step 4 of
       the request checks accepts only 1 to 256 MTUs, so the responder sends
       an invalid-request NAK and both QPs go to error. "1 to 256 MTUs" can
       also be read as at least one whole MTU, which refuses a 100-byte
       READ, so a reference model and the RTL can disagree.
     - medium
     - Open. The specification must state the READ lengths it allows, in
       bytes, and what a READ WQE of length 0 does at the requester.
     - None yet. Needs READs of 0, 1 and 100 bytes.
   * - DR-40
     - READ 12 is held behind a lost WRITE 10, and 31 of the 32 READ
       response entries are taken. The link duplicates READ 12. The execute
       stage classes the copy against ``epsn`` alone, because the bitmap is
       read only in the Mark stage, so it sees a new out-of-order READ and
       refuses it for want of two free entries. The copy gets a selective NAK
       and is counted in RX_DROP_RESOURCE, where *Classification* asks for an
       ACK and RX_DUPLICATES. The NAK makes the requester re-request the
       marked READ, which is refused the same way. A copy of a held message
       end meets the per-QP limit of eight in the same way or takes a second
       record, since the documents do not say that it finds its original's
       slot, as an atomic's copy finds its record.
     - medium
     - Open. The resource checks of an out-of-order packet must wait for the
       duplicate verdict of the Mark stage, or the execute stage must find a
       held READ or message end by its PSN, as it does for atomics.
     - None yet. Needs link duplicates of a held READ and a held message end
       while the entries and records are nearly all taken, checked against
       the counters.
   * - DR-41
     - WRITE 10 is lost and SEND 11 finds no receive WQE, so its RNR NAK
       starts a wait, and the ACKs of 12 to 20 that show holes at 10 and 11
       start no round. The wait ends with a go-back from ``rnr_psn`` 11 to
       the next PSN. A later ACK that still shows hole 10 starts a round only
       from the end of that go-back, so PSN 10, never resent, waits for the
       timeout and takes a retry.
     - low
     - Open. The wait should end with a go-back from the acknowledged PSN,
       or the first round after it should cover the holes below
       ``rnr_psn``.
     - None yet. Needs a loss just before a SEND that draws an RNR NAK.
   * - DR-42
     - SEND 6, ahead of ``epsn``, overruns its receive WQE while WQE 5 is
       still unreceived. *Error state* gives status 5 to the receive WQE in
       use, WQE 6, but the receive flush of *Geldrop-RDMA Architecture*
       gives status 5 only to its first entry, and only when the SEND at
       ``rq_consumer`` overran, so WQEs 5 and 6 are both FLUSHED. The flush
       has no place either for the local access error (status 2) that SEND
       placement can raise.
     - low
     - Open. The flush must carry the WQE index and status of the cause.
     - None yet.
   * - DR-43
     - The message-end records of a QP sit in the slots of its out-of-order
       bitmap, so the known issue of a destroyed or reloaded QP that keeps
       its bitmap also keeps up to eight records. Once 255 records are lost
       this way, no out-of-order message end of any QP can take one, and
       each draws a selective NAK. *Known issues* names only the bitmap.
     - low
     - Open. The known issue must name the records.
     - Not applicable.
   * - DR-44
     - One QP receives a stream of 32-byte SEND_ONLY messages, one frame
       every 2.2 cycles at 200 Gb/s, and one frame is lost. While the QP
       holds its bitmap every message end is held in a record, also those
       that arrive in order, because they are classed against a stale
       ``epsn`` (DR-37). Each ``PA_ADVANCE`` passes at most one record and
       queues the next from its Find stage, so advances follow at least
       seven cycles apart, three times slower than the messages arrive.
       ``epsn`` never catches up while the stream lasts, the QP keeps its
       bitmap and its eight records, and about two message ends in three
       are refused with a selective NAK. Those whose one resend is refused
       again wait for the timeout. A single loss cuts the goodput of a
       stream of small SEND or WRITE with immediate messages to about a
       third, far from the recovery target.
     - high
     - Partly fixed. One advance now passes every held WRITE with
       immediate of its run and queues their completions one a cycle, and a
       message end at the true ``epsn`` takes no record. An advance still
       stops after the first held SEND end, because the receive queue
       completes one receive WQE per advance.
     - ``tb_rsp_seq``, a unit bench (one advance passes eight records, a
       message end at the true ePSN), and ``small_stream_loss``, a two-engine test. It uses WRITEs with
       immediate, which take no receive WQE, so that 1,000 messages of 32
       bytes fit one send ring. The run with one loss must end without a
       timeout and within 2,000 cycles of the lossless run. It fails on this
       version and is a known issue (reasons in ``dv/known_issues.txt``).
   * - DR-45
     - QP 9 sends READ 100, which takes 64 responses, and then SEND 101,
       whose receive WQE is not posted, with ``rnr_delay`` 150 and
       ``timeout_ticks`` 16. The RNR NAK for 101 arrives first and starts a
       wait that ends 150 ticks later. The READ's responses then arrive
       during the wait. *Timeouts* sets the deadline again on every response
       while the oldest unacknowledged PSN is an incomplete READ, and
       *Receiver-not-ready wait* keeps the deadline at the end of the wait.
       If the response rule wins, the wait ends 16 ticks after the last
       response, long before 150 ticks, and the SEND is refused again early.
       With a longer READ the wait is stretched instead. Neither matches the
       bound that the first packet sent again leaves between ``rnr_delay``
       and 256 ticks after the NAK.
     - medium
     - Open. A response must leave the deadline alone while ``rnr_wait`` is
       set, and *Timeouts* must name the exception. The end of the wait then
       sets the retransmission deadline as it does now.
     - ``rnr_read``, a two-engine test. It sends a 64 KB READ and a SEND
       with no receive WQE behind it, posts the WQE once the RNR NAK is
       seen, requires READ responses to arrive after the NAK and checks the
       time from each RNR NAK to the next copy of the SEND. It passes at
       seed 1 (CI form), with all 64 READ responses arriving after the NAK.
   * - DR-46
     - A fetch-and-add on word X at PSN 20 and a WRITE of the same 8 bytes
       at PSN 21 leave under one doorbell without ``fence``. The atomic runs
       when ``epsn`` passes it and waits only for the placement tickets
       handed out before it. The WRITE arrives a few cycles later and is
       placed cut-through, while the atomic is still being translated and
       read. The atomic's write reaches memory after the WRITE's, so X ends
       with the atomic's result and the WRITE is lost. When the atomic's
       read comes after the WRITE's data instead, it returns that data as
       the original value. Either way the later request of the QP is seen
       by the earlier one, which *Commit* excludes by executing requests in
       PSN order. *Meeting points* gives no outcome for an atomic and a
       later WRITE or SEND of its QP on the same bytes.
     - high
     - Fixed. Placement holds a ticketed packet ahead of its mover while
       an atomic of its QP released before the packet's ticket has no
       translated word yet or a word the packet covers, and while an atomic
       of its QP that has not reached the atomic engine may be older than
       the packet. *Meeting points* gives the outcome. An atomic held
       behind a lost packet still sees a later WRITE placed out of order,
       as a READ does, and *Meeting points* asks you to fence the later
       WQE. The engines' events for pipeline A keep their table entries
       and wait in queues with a place per entry, so no atomic the packet
       waits for depends on pipeline A, which a full placement queue
       stops.
     - ``atomic_write``, a two-engine test. It posts eight fetch-and-adds,
       each followed by a WRITE of its word, first unfenced and then fenced,
       and requires every word to hold the WRITE's data. It passes on this
       version (seed 1, CI form). ``tb_placement``, a unit bench, drives the
       guard and checks that a packet waits for an earlier atomic of its QP
       on its word (also its last byte and a second piece across a page),
       one not yet translated, one queued in the table, a release being
       scanned or a hand-over event of its QP, and does not wait for a
       later atomic, another QP or another word. ``tb_read_atomic`` stops
       pipeline A and checks that twelve atomics behind six failed READs
       all reach their write responses.
   * - DR-47
     - A QP limited to 2,048 bytes a tick sends 4 KB packets and times out
       with 32 packets outstanding. Each ``PB_CONFIRM`` of the go-back adds
       one MTU to ``charge``, 131,072 bytes in all. ``charge`` has 16 bits
       (REQ bytes 166 and 167), so it wraps to 0 after every 16 confirms at
       4 KB and every 64 at 1 KB. The next new packet finds its level
       untouched by the go-back and starts at once, where *Rate limiting*
       requires a pause of about 64 ticks while the charge is repaid. A
       go-back of any multiple of 16 packets at 4 KB is charged nothing.
     - medium
     - Open. ``charge`` needs at least 24 bits, for example in the reserved
       REQ bytes 244 to 247, or each confirm should subtract its MTU from
       ``tokens``, which is already a signed 32-bit field, saturating at its
       minimum.
     - ``rate_goback``, a two-engine test. One CNP cuts a QP at 4 KB MTU to
       2,048 bytes a tick with no recovery step, the link holds its ACKs
       until the timeout's go-back has sent all 64 of its WRITEs again, and
       32 new WRITEs follow. The bytes on the link from the timeout to the
       last frame must stay within RL_BURST plus the rate times the ticks
       plus one MTU. It passes at seed 1 (CI form), with 393,216 bytes in
       198 ticks against a bound of 417,792, so the wrap of ``charge`` that
       the finding predicts is not seen there.
   * - DR-48
     - SEND 40 of QP 5 finds no receive WQE posted, and the WRITEs with
       immediate 41 to 48 behind it are accepted ahead of ``epsn``, each
       with a message-end record. The receive WQE is never posted, so the
       requester moves to error with status 7 at its RNR retry limit and
       sends nothing more. The responder QP stays READY and keeps its bitmap
       and eight records, because *Commit* frees a record only when ``epsn``
       passes it, when its TAIL fails or when the QP enters error, and the
       hold timeout ages READ response entries only. Each such connection
       holds one bitmap and eight records until you move the QP to error,
       and 32 of them take every record, after which every out-of-order
       message end of any QP draws a selective NAK. A peer that reaches its
       plain retry limit with a lost packet before held message ends leaves
       the same state.
     - medium
     - Open. Held message-end records, and the bitmap that carries them,
       should age in hold periods as held READ entries do, moving the QP to
       error after three periods. Otherwise *Known issues* must tell you to
       move a responder QP to error when its peer gives up.
     - None yet. With a hold period of 2^24 cycles a two-engine test runs
       50 million cycles. Needs the RNR retry limit reached with WRITEs with
       immediate behind the refused SEND and the free counts read after
       three hold periods.
   * - DR-49
     - SEND 7 of QP 12 waits in lane 2 while its receive WQE 3 is read, and
       the QP's line is evicted meanwhile, since a lane holds no pin. The
       WQE comes back as a ``PA_RWQE``, misses, and the fill gets SLVERR. On
       the failed line, which reads RESET with RSP zero, the return frees its
       buffer entry, and ``park_valid`` reads 0, so lane 2 is never
       released. Its events and their receive cells stay taken. You then
       issue MODIFY, which reads the written-back RSP with ``rq_prefetch``
       past WQE 3, slot 3 not loaded and ``park_valid`` set. The QP waits
       for a WQE read that was already answered, its SENDs join lane 2 until
       it is full and are then dropped, and the requester reaches its retry
       limit. *Waiting for a receive WQE* relies on a release that never
       comes.
     - medium
     - Partly fixed. The lane unit keeps the QP of each lane, and an
       operation at the execute stage whose RSP names no lane drains its
       QP's lane: the events go back into pipeline A as new arrivals, the
       failed line drops them and frees their cells, and the lane is freed
       with its last read. This needs ``gdr_rsp_seq`` to connect the lane
       unit's ``seq_park_unnamed`` input, which it does not yet. A
       ``PA_RWQE`` that meets a failed line still frees its entry, as
       *Context errors* states, so a MODIFY that reads the line without RSP
       written again still waits for that WQE (a known issue of the
       specification). The two-engine test also shows the livelock of DR-17,
       with the fillers evicted from the ready set before they send.
     - ``recv_fill_fail``, a two-engine test. The link holds a SEND until
       just after its receive doorbell, six send doorbells of QPs of the
       same responder set then turn the set over, and the refill of the line
       is made to fail. The pair is then written again and brought back by
       MODIFY, and further SENDs must complete. It passes on this version
       (seed 1, CI form). Its earlier failure, engine 1 sending nothing
       while six busy QPs shared the set, matches the livelock that DR-17's
       rules now prevent, which was not traced in this test. The test does
       not reach the lane that this finding predicts to stay held.
   * - DR-50
     - *Not built in this version* still lists the in-order SEND that waits
       for its receive WQE, saying that such a SEND is dropped and recovered
       by a sequence NAK. *Waiting for a receive WQE* and the architecture
       describe the lanes that hold it instead, and a test written from one
       section fails against the other.
     - low
     - Open. Remove the row from *Not built in this version*, or state
       which cases of a SEND waiting for its WQE are not built.
     - Not applicable.
   * - DR-51
     - A READ-heavy QP crosses a congested link. Its responses carry CE,
       but only a request that passes step 1 of the request checks makes a
       QP send a CNP, and READ and atomic responses are never limited. The
       requester never tells the responder, and the responder's rate is
       never cut, so READ traffic escapes congestion control whatever
       RL_CUT is.
     - low
     - Open. The requester should send a CNP for a response with CE, and
       the responder should charge the READ responses of a QP to that QP's
       token bucket, or the specification must state that READ responses
       are not rate limited.
     - Not applicable until the rule is decided.

Findings of the protocol models
===============================

The two models of *Protocol models* found the cases below in ``make
model`` runs. Switching a model's rule back to the plan's first wording
brings its case back, except for PM-07, which was fixed in the model itself
and has no switch. These are findings of the models, not of the review. Each rule that removes
a case is part of the specification, and each case is a directed test of
the same name.

.. list-table:: Model findings
   :header-rows: 1
   :widths: 7 33 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PM-01
     - The ACK covering a READ and an atomic is lost while both responses
       arrive. The timeout round finds nothing to resend, nothing asks for
       an ACK, and the retry limit moves the QP to error.
     - high
     - A READ or atomic response acknowledges every PSN before its request.
     - Found by ``make model``. ``atomic_loss``, a two-engine test, loses
       the ACKs behind a WRITE, a READ and an atomic. It passes on this
       version (seed 1, CI form).
   * - PM-02
     - A message end behind a hole cannot get a record, and every resend of
       it draws another selective NAK, so the link never goes quiet.
     - high
     - A selective NAK resends its PSN at most once per recovery round.
     - Found by ``make model``. No test, because message-end records are
       not built.
   * - PM-03
     - An atomic refused for lack of an entry is queued for resending, a
       duplicate of it executes and its response arrives before the
       retransmission leaves, so an answered request is sent again.
     - high
     - The confirm step discards a retransmission whose PSN has been
       acknowledged or marked since it was chosen.
     - Found by ``make model``. The WRITE form is covered by ``tb_retx``, a
       unit bench. The atomic form is not built.
   * - PM-04
     - An atomic held behind a missing READ arrives again and executes
       before ``epsn`` reaches it, then again when ``epsn`` passes.
     - high
     - A duplicate of a held READ or atomic is only acknowledged.
     - Found by ``make model``. ``atomic_loss``, a two-engine test, holds an
       atomic behind a lost READ request and duplicates it. It passes on
       this version (seed 1, CI form).
   * - PM-05
     - With the READ as the oldest unacknowledged PSN and the window full, a
       READ response is lost, and a re-request under a new PSN can never
       leave.
     - high
     - A lost READ response is re-requested under the READ's own PSN.
     - Found by ``make model``. ``read_order``, a two-engine test (DR-15),
       passes on this version (seed 1, CI form).
   * - PM-06
     - With one responder entry, an atomic overtakes its READ and takes the
       entry, so the READ at ``epsn`` is refused for ever.
     - high
     - One entry of each pooled resource is kept for the packet at
       ``epsn``.
     - Found by ``make model``. No test, because READs and atomics are not
       built.
   * - PM-07
     - A HEAD of a missing QP in pipeline A and its wake event in pipeline B
       both allocate from a pending pool with two entries free, and the pool
       overflows.
     - high
     - The pool serves pipeline A before pipeline B in one cycle, and B
       sees what A took.
     - Found by ``make model``. Covered by ``tb_ctx_cache``, a unit bench.
   * - PM-08
     - A QP re-enters the ready set while an ACK of its own still waits in
       its replaying list, and a send overtakes the ACK in pipeline B.
     - high
     - A send from the ready set is issued only while its QP has no miss
       entry.
     - Found by ``make model``. Covered by ``tb_ctx_cache``, a unit bench.
   * - PM-09
     - A sender that always has work pins the only way of its set, and
       another QP's miss waits for ever.
     - high
     - The holder leaves the ready set after its current packet (DR-17).
     - Found by ``make model``. Covered by ``tb_ctx_cache``, a unit bench.
   * - PM-10
     - A HEAD parks in a pending list and its TAIL finds the pool full, so
       an accepted packet loses its TAIL.
     - high
     - A parked HEAD reserves a second entry for its TAIL (DR-02).
     - Found by ``make model``. Covered by ``tb_ctx_cache``, a unit bench.
   * - PM-11
     - Two events of one QP in consecutive cycles, without forwarding, lose
       an update.
     - high
     - The read stage forwards from every later stage up to the write.
     - Found by ``make model``. Covered by ``tb_ctx_cache``, a unit bench.
   * - PM-12
     - The requester sends the next atomic while the previous one's response
       is lost. The next atomic takes the record, and the duplicate of the
       previous one finds no record and is dropped, so its result never
       arrives.
     - high
     - The requester keeps atomics at most as many apart, in atomic order, as
       there are records per QP (four).
     - Found by ``make model``. ``atomic_loss``, a two-engine test, posts
       five atomics on one word under one doorbell and loses the first
       response. It passes on this version (seed 1, CI form).
   * - PM-13
     - A duplicate atomic finds its record not yet done and is executed
       again, taking a record while the first execution still runs.
     - high
     - A duplicate that finds its record not done is dropped. The first
       execution's response is still to come.
     - Found by ``make model``. ``atomic_loss``, a two-engine test, has the
       link duplicate an atomic 20 cycles after it, while the first
       execution waits for a 400-cycle memory. It passes on this version
       (seed 1, CI form).
