===========================
Geldrop-RDMA Verification
===========================

The top-level testbench runs two engines back to back. Each engine has its
own host-memory model, doorbell driver, register driver and MSI monitor, and
a link model joins the transmit stream of each engine to the receive stream
of the other. A transaction-level reference model in C, written from
*Geldrop-RDMA Interface Specification* alone, predicts the bytes that every
message leaves in host memory and every completion entry. The bench reads
no RTL and no RTL package. It knows the engine only by the ports of
``gdr_engine``.

You run the top-level tests with ``make test``, together with the unit
benches. The bench in ``dv/top/common`` is built once as ``tb_top``, and
every test runs on that build, chosen with ``+test=<name>``. The model is in
``dv/model``. After the simulation, ``post.sh`` parses every transmitted
frame with Scapy.

The whole build takes about 770 s, of which about 260 s is the Verilator
front end and 500 s the C++ compile. While you develop, you can build a
model that holds fewer tests. Give ``run_tests.py`` the option
``--top-option +define+TB_ONLY``, and ``--top-option +define+TB_WITH_<FILE>``
for each further test file it should compile (``RATE``, ``TPUT``, ``CTX``,
``POOLS``, ``REVIEW``, ``REVIEW2`` or ``RESPONDER``). Such a model always holds the tests
of ``tb_tests.svh``, ``tb_tests_read.svh``, ``tb_tests_send.svh`` and
``tb_tests_sack.svh``. ``make test`` compiles every file.

To add a test, you write a task ``test_<name>`` in an include file under
``dv/top/common`` and put the line ```TB_REGISTER_TEST(<name>)`` below it.
You then add a folder ``dv/top/<name>/`` with a ``files.f`` that defines
``TB_TEST=test_<name>``, a ``budget`` file that holds the cycle budget of
the full form, and a ``post.sh`` that runs the frame checker. Every test shares one
build, so its ``files.f`` lists the same sources as the others, and a new
include file needs its own ```include`` line in ``tb_bench.sv``.

Testbench
=========

.. list-table:: Bench components
   :header-rows: 1
   :widths: 24 76

   * - Component
     - Behaviour
   * - Host memory (``tb_axi_mem``)
     - AXI4 slave on the DMA master, 512 bits, 64-bit addresses, all 16 IDs.
       The first data beat or write response comes 400 cycles after the
       request, and a test can give the write responses of one memory
       another latency (``set_write_latency``), or draw the latency of each
       read and each write response from a range of its own
       (``set_memory_latency``). Read data of different IDs
       is interleaved at random, in order per ID. Every channel can stall at
       a set percentage. Address ranges can be marked to answer SLVERR, and
       the next read burst that starts in a range can be made to answer
       SLVERR once. The storage and the checks of each write are in C
       (``tb_host.c``).
   * - Doorbell and register drivers (``tb_host_drv``)
     - AXI4 writes of 64-byte records, single or in bursts, and AXI4-Lite
       accesses with AW and W in random order. Both can pause at random.
   * - Link (``tb_link_port``, ``tb_link.c``)
     - Stores each frame and forwards it after a fixed delay. On a fixed
       seed per direction it drops, duplicates, reorders, corrupts one byte
       after the transport header (so only the CRC fails), sets the MAC
       error bit, marks CE (fixing the IPv4 checksum), and forges a copy of
       a WRITE beyond the window aimed at a canary buffer. A test can also
       drop, duplicate or delay the nth frame of one opcode in one
       direction, counted from when it sets the rule. The MAC side
       either paces to 200 Gb/s or stays ready, with a ready pattern on
       transmit and valid gaps on receive. A test can also drop chosen
       copies (or every copy) of one PSN toward one QP and ask how many
       were dropped, and hold back the ACKs of up to 64 QPs that cover a
       chosen PSN until it releases them at a chosen cycle. It can place
       a forged WRITE at any PSN toward a QP, and mark CE on the next
       request toward a QP only. It can also send a packet of any opcode
       with random extension and payload bytes, whole or with a bad CRC, a
       MAC error, or 8 bytes fewer or more than its IP length says, and a
       one-beat frame of any bytes. No monitor follows these bench frames. The link counts the payload
       bytes of every request sent, sent again (a PSN the QP had already
       sent) and dropped, and the sequence and selective NAKs each engine
       sends. A test can stop the transmit ready for a drawn number of
       cycles at a set rate, and can seed a direction's impairments from
       the test's seed. A loop-back switch per engine (``loop_back_engine``)
       sends the engine's frames through its own direction back to its own
       receive port, where every check still applies, and the model then
       connects its QPs to QPs of the same engine. Every transmitted frame is
       written to ``frames.txt`` in the bench's build folder.
   * - Reference model (``gdr_model.c``)
     - Keeps an image of each host memory, the region, CQ and MSI tables and
       every QP. A doorbell makes it take the posted WQEs in index order and
       decide each message as a whole: the region checks at the responder,
       the bytes placed, the QP errors and every completion entry with its
       fields. A READ copies the responder's bytes into the requester's
       image and an atomic runs once on the responder's image, both at the
       point of the doorbell, so a later WQE of the QP sees their effect.
       A WRITE packet whose target bytes meet a page-table entry that is
       not valid fails with a remote access error, and a READ or atomic
       whose result fails its translation (``lkey`` without
       ``local_write``, or an entry that is not valid) completes with a
       local access error once the responder has run it. A test can clear
       the valid bit of one page-table entry (``tb_page_invalid``) before
       it writes the region entry.
       A READ stays open until a fenced WQE of its QP is taken. While it is
       open, every byte that a later WRITE or atomic of the same QP changes
       in its source gives the matching target byte the new value as a
       second allowed value, and nothing else may change what it returns.
       The READ and atomic part is in ``gdr_model_ra.c``.
   * - Frame checker (``check_frames.py``)
     - Parses Ethernet, 802.1Q, IPv4 or IPv6 and UDP with Scapy and the
       transport header by the specification's offsets. Checks the IP and
       UDP lengths, the IPv4 header checksum, ECT(0), the UDP port and zero
       checksum, the opcode and payload length, the transport header
       checksum and the CRC-32 trailer with zlib. It runs after every
       two-engine test.

Set-up follows the specification's software steps: registers after
INIT_DONE, region entries with page tables, CQ and MSI entries through the
indirect tables, whole context lines in host memory, WQEs in the send queue
and a doorbell. Pages of a region are mapped in reverse physical order, so
a translation error moves bytes to a wrong page.

Every two-engine test has a full form and a CI form. ``make test`` runs the
CI form by giving ``+ci``, and ``make regress`` runs the full form, which
measures the throughput and recovery figures. A CI form keeps every check
and the corner its test exists for, and only sends less traffic.

.. list-table:: CI forms
   :header-rows: 1
   :widths: 22 39 39

   * - Test
     - Full form
     - CI form
   * - ``sack_recovery``
     - 16 QPs, 16 messages of 256 KB each per run, 0.1% loss
     - 4 QPs, 1 message of 256 KB each per run, 2% loss, 150,000 cycles
   * - ``sack_pools``
     - 288 QPs each way
     - 264 QPs each way
   * - ``destroy_holes``
     - 16 pairs, six rounds
     - 8 pairs, two rounds
   * - ``write_stress``
     - Four rounds of traffic
     - Two rounds of traffic
   * - ``write_imm_burst``
     - 256 WRITEs with immediate
     - 64 WRITEs with immediate
   * - ``send_msg_end``
     - 40 QPs fill the message-end pool
     - 33 QPs fill the message-end pool
   * - ``atomic_replay``
     - 1,000,000 cycles for each step
     - 200,000 cycles for each step
   * - ``rsp_atomic_gate``
     - 12 rounds on 24 QPs, 16 rounds on 3 QPs
     - 4 rounds on 24 QPs, 8 rounds on 3 QPs
   * - ``send_end_refused``
     - 16 rounds
     - 8 rounds
   * - ``write_page_invalid``
     - 6 QPs
     - 2 QPs
   * - ``read_result_access``
     - 8 QPs in each case
     - 4 QPs in each case
   * - ``ram_read_data``
     - 4 batches of READs, 2 of atomics
     - 2 batches of READs, 1 of atomics
   * - ``enable_receive``
     - 4 rounds
     - 2 rounds
   * - ``lane_head_order``
     - 16 rounds
     - 8 rounds
   * - ``loopback_pairs``, ``loopback_pairs_loss``
     - 8 pairs, 16 rounds
     - 3 pairs, 6 rounds
   * - ``loopback_many_pairs``
     - 16 pairs, 16 rounds
     - 16 pairs, 6 rounds

The other tests have one form. ``sack_random`` runs its 20 pairs in both
forms, because a smaller run no longer reaches the pool and window corners
it was written for.

The short form of ``sack_recovery`` drops 2% of the frames, because its
256 data frames a run would lose none at the 0.1% of the target. Its budget
is 150,000 cycles, a few times its traffic, so that a stalled run ends
early. It prints its figures but does not check them against the targets,
because they cannot stand for them (see "Selective recovery").

Every wait ends after a bound in cycles with a failed check. The waits of
the library (``wait_complete``, ``quiesce``, ``wait_holes``, the table
and QP command polls) take the bound as an argument, and a step that
misses its completions (``wait_step``) ends the test with its failure,
because the later steps build on it. Each test also has a cycle budget.
The CI form has 2,000,000 cycles. The budget of the full form is in the
``budget`` file of the test's folder, and ``run_tests.py --full`` passes it
as ``+cycle_limit`` when it is given no ``--plusarg``. A plusarg can change
the size of a test (``+recovery_sample`` in ``make recovery``), so such a
run keeps the bench's full-form budget of 60,000,000 cycles, and
``+cycle_limit=N`` sets another. A test still running when its budget is
spent fails one check that names the test and the budget, and ends, so a
test that waits on a handshake that never comes fails in simulated time
and never reaches the wall-clock limit of ``make test`` or ``make regress``.

The budget of a full form is three times its length at seed 1 plus the
longest single wait bound of the test (400,000 cycles unless the test
gives a longer one), rounded up to 100,000 cycles. A wait that misses its
bound therefore fails with its own message before the budget ends the
test. The lengths below were measured with ``python3 dv/scripts/run_tests.py
--full`` (the runner of ``make regress``) on the ``make test`` build, at
seed 1, one test a process and two at a time. The wall time includes the
frame checker. The machine has 8 cores and was shared with other builds and
a synthesis run, so the wall times are upper bounds. Those of
``read_loss`` and ``read_flush`` were taken again once the machine was
less loaded, since the first run took 1,490 s and 358 s under memory
pressure. ``ctx_fill_set`` was measured after its last change, on a
development build that holds its test file. The lengths of the tests that
fail stop where they fail. ``destroy_holes`` stops in its third of six
rounds, so its budget is taken from the rounds it ran (about 230,000
cycles each). The budget of
the regression form of ``sack_recovery`` is three times its traffic at
200 Gb/s (two runs of 16 QPs with 16 messages of 256 KB each) plus one
wait bound. At seed 1 its lossless run stalls before cycle 1,001,501
with 224 of 256 messages posted and 128 outstanding, and the budget
ends it.

``make regress`` has not been run as a whole. The simulations other than
``sack_recovery`` took 1,588 s of wall time one after another, and the
longest took 178 s (``sack_pools``). On 8 cores, with the largest budgets
started first, they should take about 4 minutes after the two-engine
build, so ``make regress`` should end well within an hour apart from
``sack_recovery``, which ends at its budget after about 35 minutes of CPU
time.

.. list-table:: Full forms at seed 1
   :header-rows: 1
   :widths: 28 18 14 18 22

   * - Test
     - Cycles
     - Wall time (s)
     - Budget (cycles)
     - Result
   * - ``atomic_evict``
     - 52,525
     - 14
     - 600,000
     - Passes
   * - ``atomic_loss``
     - 98,538
     - 28
     - 700,000
     - Passes
   * - ``atomic_replay``
     - 128,077
     - 27
     - 1,400,000
     - Passes
   * - ``atomic_write``
     - 44,911
     - 15
     - 600,000
     - Passes
   * - ``ctx_fill_error``
     - 57,579
     - 19
     - 600,000
     - Passes
   * - ``ctx_fill_read``
     - 231,888
     - 83
     - 1,100,000
     - Known issue
   * - ``ctx_fill_set``
     - 56,433
     - 22
     - 800,000
     - Passes
   * - ``destroy_holes``
     - 693,612
     - 139
     - 5,300,000
     - Known issue
   * - ``drop_qp_state_count``
     - 18,543
     - 7
     - 500,000
     - Known issue
   * - ``drop_runt_bound``
     - 11,310
     - 5
     - 500,000
     - Known issue
   * - ``enable_receive``
     - 28,174
     - 9
     - 500,000
     - Known issue
   * - ``lane_head_order``
     - about 210,000
     - 35
     - 1,200,000
     - Passes
   * - ``latency``
     - 42,509
     - 20
     - 600,000
     - Passes
   * - ``loopback_pairs``
     - 287,309
     - about 70
     - 1,100,000
     - Passes
   * - ``loopback_pairs_loss``
     - 302,538
     - about 70
     - 1,100,000
     - Passes
   * - ``parked_packets``
     - 74,714
     - 35
     - 2,300,000
     - Passes
   * - ``qp_reuse``
     - 32,458
     - 16
     - 500,000
     - Passes
   * - ``ram_read_data``
     - 35,700
     - 7
     - 600,000
     - Passes
   * - ``rate_cnp``
     - 40,942
     - 10
     - 1,200,000
     - Passes
   * - ``rate_evict``
     - 412,585
     - 82
     - 1,700,000
     - Known issue
   * - ``rate_goback``
     - 44,462
     - 8
     - 600,000
     - Passes
   * - ``rate_regs``
     - 23,885
     - 5
     - 2,100,000
     - Passes
   * - ``rate_share``
     - 43,116
     - 8
     - 2,200,000
     - Passes
   * - ``read_basic``
     - 57,292
     - 23
     - 600,000
     - Passes
   * - ``read_corrupt``
     - 108,529
     - 41
     - 800,000
     - Passes
   * - ``read_error``
     - 80,749
     - 32
     - 700,000
     - Passes (seed 1, CI and full form)
   * - ``read_flush``
     - 116,335
     - 29
     - 800,000
     - Passes
   * - ``read_loss``
     - 106,641
     - 27
     - 2,400,000
     - Passes
   * - ``read_order``
     - 87,662
     - 26
     - 700,000
     - Passes
   * - ``read_progress``
     - 27,081
     - 6
     - 1,100,000
     - Passes
   * - ``read_result_access``
     - 33,264
     - 12
     - 500,000
     - Known issue
   * - ``ready_set_pin``
     - 803,442
     - 143
     - 2,900,000
     - Known issue
   * - ``recv_fill_fail``
     - 205,159
     - 46
     - 1,100,000
     - Known issue
   * - ``recv_flush_race``
     - 17,071
     - 5
     - 500,000
     - Passes
   * - ``recv_idle_qps``
     - 303,682
     - 77
     - 1,400,000
     - Known issue
   * - ``reset_traffic``
     - 42,771
     - 11
     - 1,200,000
     - Passes
   * - ``rnr_read``
     - 21,261
     - 7
     - 500,000
     - Passes
   * - ``rsp_atomic_gate``
     - about 100,000
     - 20
     - 800,000
     - Passes
   * - ``sack_pools``
     - 731,950
     - 178
     - 2,600,000
     - Passes
   * - ``sack_random``
     - 51,563
     - 14
     - 2,200,000
     - Passes
   * - ``sack_recovery``
     - 9,200,000
     - 3,382
     - 9,200,000
     - Known issue (stall)   * - ``sack_timeout_ack``
     - 70,124
     - 17
     - 700,000
     - Passes
   * - ``sack_wrap``
     - 30,570
     - 8
     - 500,000
     - Passes
   * - ``send_basic``
     - 31,661
     - 7
     - 500,000
     - Passes
   * - ``send_end_refused``
     - about 210,000
     - 41
     - 1,100,000
     - Passes
   * - ``send_flush``
     - 40,333
     - 9
     - 600,000
     - Passes
   * - ``send_loss``
     - 33,420
     - 8
     - 800,000
     - Passes
   * - ``send_msg_end``
     - 433,429
     - 103
     - 1,800,000
     - Known issue
   * - ``send_recv``
     - 22,538
     - 5
     - 500,000
     - Passes
   * - ``send_rnr``
     - 36,269
     - 8
     - 600,000
     - Passes
   * - ``send_stream``
     - 26,444
     - 8
     - 500,000
     - Passes
   * - ``small_stream_loss``
     - 284,750
     - 66
     - 1,300,000
     - Known issue
   * - ``throughput``
     - 614,161
     - 126
     - 2,300,000
     - Passes
   * - ``write_basic``
     - 26,669
     - 7
     - 500,000
     - Passes
   * - ``write_imm_burst``
     - 27,260
     - 7
     - 500,000
     - Known issue
   * - ``write_page_invalid``
     - 51,212
     - 13
     - 600,000
     - Known issue
   * - ``write_protection``
     - 17,455
     - 6
     - 500,000
     - Passes
   * - ``write_stress``
     - 22,059
     - 7
     - 2,100,000
     - Passes

Checks on every run
===================

.. list-table:: Invariants
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Completion order and fields
     - Every entry written to a CQ ring is compared with the head of the
       model's list for its QP and side: ring slot, phase, opcode, status,
       flags, WQE index, and for OK entries the length and immediate. At the
       end no expected entry may remain.
   * - Exactly-once placement
     - Every engine write is checked when it happens: each byte must belong
       to a message target, a context line's RSP, REQ and REC, a CQ ring or
       an MSI address. At the end each target byte must hold the model's
       value and have been written at least once and at most once more than
       the number of corrupted or MAC-error copies of its packet (WRITE or
       READ response) that the link delivered. A byte that several messages
       write, such as a WRITE's byte that an atomic then updates, may be
       written once per message. A compare-and-swap that misses may write
       its unchanged value once or not at all. Every other tracked byte must
       be unchanged.
   * - Window
     - An ACK may cover with ``cum_psn`` and its SACK ranges only PSNs that
       the link delivered intact. A request delivered 256 or more PSNs
       past the highest PSN up to which the link has delivered every
       packet of its QP is beyond the window whatever the responder's
       ``epsn``, so it never counts as delivered and an ACK that covers it
       fails. Its ranges must be at most four separate
       runs in increasing order, each between ``epsn`` + 1 and ``epsn`` +
       255, and the ranges past ``sack_count`` must be zero. Forged copies
       beyond the window must be dropped: RX_DROP_WINDOW equals the number
       delivered, and the canary buffer they aim at is never written.
       At the end of every test one READY QP of each engine is sent two
       forged WRITEs, at ``epsn`` + 256 and ``epsn`` + 2^23. Where no QP
       of the test is in READY, the probe connects a pair of its own (QP
       0xFF00 or 0xFF01). Both WRITEs must raise RX_DROP_WINDOW and draw
       no ACK or NAK.
   * - Sequence NAK
     - Every sequence NAK must name ``cum_psn`` + 1 in ``nak_psn``.
   * - Transmit order
     - Each QP's first copies leave in PSN order, and the resends of each
       round leave in increasing PSN order. A go-back leaves out no PSN
       that is neither acknowledged nor marked. Every round that no frame
       taken can start counts as a timeout's, and at the end an engine's
       TIMEOUTS must be at least its count. See "Transmit order" below.
   * - No acknowledged packet sent again
     - A request leaving an engine, first copy or resend, must not carry a
       PSN covered by the ``cum_psn`` or a SACK range of an ACK that engine
       received intact at least 64 transmit-idle cycles before the frame's
       first beat. A transmit-idle cycle of an engine is a cycle in which
       its ``tx_axis_tvalid`` is low, as in Rule RX-1, because a packet
       committed before the ACK arrived may wait behind other frames. The link follows each
       requester's bitmap pool in ACK arrival order, by the borrow and
       return rules of the specification. The ranges of an ACK that finds
       the pool empty and the QP without a bitmap are ignored by the
       requester, so they do not count here either. A resend is exempt,
       printed and counted when a request that the engine had taken was
       still unanswered at the covering ACK and the receive port was held
       back since, as described below the link model invariants.
   * - No answered READ or atomic sent again
     - A READ request or atomic is answered when all its responses have
       reached the requester intact. Once it is answered and acknowledged,
       it must not leave again after 64 transmit-idle cycles. It is
       acknowledged when an ACK covers it, or when one of its responses
       arrived while the QP held no retransmission bitmap, because such a
       response moves the acknowledged PSN past it (section "Retransmission
       and congestion" of the interface specification). An answered request
       that is not acknowledged may be sent again whole by a round. A READ
       re-request must start at a response boundary that the requester had
       not received 64 transmit-idle cycles before. A READ or atomic whose
       response is incomplete may leave again after an ACK covered it only
       as a re-request drawn by its last response or in a timeout's round.
       Each run of such sends in increasing PSN and offset order counts as
       one timeout's pass, and at the end an engine's TIMEOUTS must be at
       least its count.
   * - Stream and AXI rules
     - Transmit beats full except the last, contiguous last ``tkeep``, no
       idle cycle inside a frame, payload held until taken, ``tuser`` 0.
       DMA bursts of size 6, INCR, 64-byte aligned, within 4 KB, at most 64
       reads and 32 writes outstanding, W in AW order, RREADY and BREADY
       high. Every valid and ready low during reset.
   * - Frame counts
     - RX_PACKETS plus the seventeen drop counters equals the frames the
       link delivered. TX_PACKETS equals the frames captured.
       RX_DROP_MAC_ERR and RX_DROP_CRC equal the MAC-error and corrupted
       frames delivered. TX_BYTES equals the bytes captured, and RX_BYTES
       equals the bytes delivered when no frame was dropped.
   * - Idle at the end
     - Streams and memories quiet, no QP or table command busy, STATUS
       without DMA_ERROR. Every QP is destroyed and its written-back line
       must show the model's ``epsn`` and ``next_psn``, ``acked_psn`` and
       ``oldest_psn`` equal to it, no bitmap, no message-end record, nothing
       outstanding, no go-back and no retransmission owed. A QP the model
       put in error must have both error bits set.
   * - Hang
     - Every wait of the library and of the tests has a bound in cycles
       and fails a check with a message when the bound passes. Each test
       also has a cycle budget, and a test still running when the budget
       is spent fails one check that names it and ends.

The three invariants of the link model requirement are checked in every
two-engine test by the checks below. The checks in ``tb_link.c`` and
``tb_host.c`` run on every frame and every memory write as it happens, for
every QP whose context line the bench wrote with ``tb_qp``, which every
test uses through ``connect`` or directly. A broken rule adds a failed check
(``tb_fail_text``), and ``finish_test`` ends the simulation with an error
when any check failed, so the test fails. Every two-engine test ends in
``final_checks``, so the end-of-test parts run in each of them. A test that
stops early because a step missed its completions (``wait_step``) skips
``final_checks``, but it has already failed a check.

.. list-table:: Link model invariants
   :header-rows: 1
   :widths: 24 52 24

   * - Invariant
     - Checks in the bench
     - Tests
   * - Every message lands once and completes in work-request order
     - ``gm_cqe_check`` (``gdr_model.c``) on every completion entry as it
       is written, ``wait_complete`` for entries that never come, and
       ``tb_mem_write`` and ``tb_mem_compare`` (``tb_host.c``) for every
       byte placed. A QP cut by a reset or a retired QP keeps only the
       order of its entries (``tb_lenient``).
     - Every two-engine test. Order only for the cut pairs of
       ``reset_traffic``, ``destroy_holes``, ``ctx_fill_read`` and
       ``recv_flush_race``
   * - No packet outside the window is accepted
     - ``tb_check_ack`` and ``tb_delivered`` (``tb_link.c``) on every ACK,
       the canary buffer and RX_DROP_WINDOW for the forged copies, and
       ``probe_window`` (``tb_library.svh``) at the end of the test.
     - Every two-engine test. Forged copies in ``write_stress`` and
       ``sack_random``
   * - No acknowledged packet is sent again
     - ``tb_check_resend`` (``tb_link.c``) on every request an engine
       sends, with ``tb_requester_pool`` following the requester's bitmap
       pool. READ and atomic requests are checked against their responses
       (``tb_read_sent``), and each QP's transmit order against the rounds
       (``tb_order_sent``).
     - Every two-engine test

The link follows the first 65,536 PSNs of each QP from the PSN it was
connected at. A request sent or delivered, or an ACK sent, with a PSN past
them fails a check that names the QP and the PSN, because the checks above
cannot run on it. A request that an engine sends with a PSN before the
first one fails in the same way. By a reading of the tests none sends that
many on one QP (the most is 32,000, in the sample of ``sack_recovery``), so
a longer test must first widen the link's tables. A request toward a QPN
that the model does not know is not checked by ``tb_check_resend``.

``tb_check_resend`` follows Rule RX-1 of *Geldrop-RDMA Interface
Specification* (section "Retransmission and congestion"). An ACK counts
from the cycle its last beat is taken on the requester's receive port, and
a request that carries a PSN the ACK covers fails once 64 transmit-idle
cycles of the requesting engine have passed since that beat. The rule makes
no claim while a request received ahead of the ACK waits for the
responder's pipeline, or while the ACK's QP is not cached. Neither shows on
the ports. What does show is the receive port held back
(``rx_axis_tvalid`` high with ``rx_axis_tready`` low), which the engine
does only when its internal queues are full. A late resend is therefore
exempt when the requester's receive port was held back in at least one
cycle between the last beat of the latest ACK that covers the PSN and the
resend, and the engine had a request waiting when that ACK arrived. A
request waits from the cycle the link delivers it in order until the
engine sends an ACK that covers it or a READ or atomic response to it or
to a later request of its QP. An engine that has received no request holds
none ahead of an ACK, so in a test whose traffic runs one way every late
resend fails. Every exempt resend is printed with its QP, PSN, cycles and
held-back cycles, and counted (``sack_random`` prints the counts). Every
other late resend fails. An ACK that the engine drops at HEAD because every miss
entry is busy (CACHE_DROP_MISS) also counts as taken, because the counter
does not name the packet. The timeout's resend that such a drop leads to
therefore fails, although the rule makes no claim for an ACK whose QP is
not cached.

The exemption and the rule differ in two ways:

* A held-back cycle after the ACK does not prove that a request ahead of
  the ACK waited in the responder's pipeline. A request also stays
  unanswered while the responder coalesces its ACKs, so a late resend
  that the rule covers passes when the port happened to be held back in
  that span.
* A request can wait ahead of the ACK while the port stays ready, for
  example behind a context miss or with the queues not yet full, so the
  check can fail a resend on which the rule makes no claim. The context
  miss is not modelled, so a test whose QPs do not all fit in the cache
  can fail here for that reason.

The link keeps the last 32 ACKs applied to each QP for the lookup. When
none of them covers the PSN, the oldest is used, which is later than the
covering ACK and so narrows the exemption, and the message says so.

Five read-only registers report the free counts of the pools (0x0200 to
0x0210: responder bitmaps, requester bitmaps, message-end records, receive
WQE buffer entries, READ response entries). A test that reads them first
checks that each reads its full pool after reset. If one does not, every
later pool check of that engine fails rather than trusting the value.

Transmit order
---------------

The order check (``tb_order_sent`` in ``tb_send.c``) follows every request
that an engine sends for a QP the bench connected, from the PSN it was
connected at. It follows the section "Posting work" of *Geldrop-RDMA
Interface Specification*, where WQEs are sent in index order, and the
table "Requester reactions", where a go-back sends every unmarked PSN from
``nak_psn`` up in order.

A request is a first copy when no earlier request of its QP carried its
PSN, and a resend otherwise. First copies must leave in PSN order with
none left out, because PSNs are given in order and every PSN given is sent.
A first copy whose PSN is past the next one fails, so a packet that waits
while later packets of its QP go first is found when the first of them
leaves.

A round is the set of resends that one event at the requester starts: a
sequence or receiver-not-ready NAK (a go-back from ``nak_psn``), the first
ACK per acknowledged PSN whose SACK ranges find the bitmap pool empty (a
go-back from the acknowledged PSN), an ACK with SACK ranges (a round of
holes), a selective NAK (one PSN), or a timeout (a go-back from the oldest
unacknowledged PSN). The first copies form a round of their own. The check
keeps an event, as its frame is taken on the requester's receive port, only
when the table "Requester reactions" and the section "Receiver-not-ready
wait" let that frame start a round:

* A sequence NAK is kept with its ``nak_psn``.
* A receiver-not-ready NAK is kept when its ``nak_psn`` is at or after the
  acknowledged PSN, before the next PSN sent and no wait is running. Until
  the resend from ``nak_psn`` leaves, or the acknowledged PSN passes it,
  every later frame is taken only as an ACK.
* An ACK with SACK ranges is kept as a round of holes when it shows a PSN
  that is neither acknowledged nor marked between the later of the
  acknowledged PSN and the end of the last round, and one past the highest
  mark. That span is the round's, and the end of the last round moves to
  its top.
* A selective NAK is kept when its ``nak_psn`` is at or after the
  acknowledged PSN, before the next PSN sent, at or after the end of the
  last round, and not the PSN last resent for a selective NAK. That PSN is
  remembered until a go-back or a timeout's round starts or the
  acknowledged PSN passes it. While the QP holds a bitmap, every PSN
  resent for a selective NAK since the last go-back or timeout's round is
  remembered in the same way, so a second selective resend of a PSN in one
  round fails. A selective NAK with SACK ranges keeps both its PSN and its
  round of holes, and its PSN is compared with the end of the rounds before
  the frame.

The end of the last round follows the highest mark of each round of holes.
A go-back or a timeout's round moves it to the next PSN sent when its first
resend leaves, which is never after the next PSN the requester held when the
round started. The check's end is therefore never after the requester's own
``round_end``.

A resend whose PSN is above the last resend of the QP continues the open
round, except that a round of holes ends at its highest mark. The check
never closes a go-back, so a resend that continues one also uses up a kept
round of holes whose span holds it. Otherwise that event would stay and
claim a later timeout's resend of the same PSN. A resend at
or below it starts a new round and uses up the oldest kept event that fits
it:

* a go-back fits when its PSN is at or below the resend and every PSN in
  between is acknowledged, marked, or a READ that has had a response,
* a selective NAK fits only a resend of its own PSN, which may also come
  between the resends of another round,
* a round of holes fits a resend inside its span.

The requester takes its events in arrival order, so when an event starts a
round, the go-backs and rounds of holes taken before it are dropped too.
Such an older event either acted only as an ACK or started a round whose
resends were all withdrawn.

A timeout does not show on the ports, so a new round that no waiting event
fits passes only when it starts at or below the oldest PSN that the ACKs
and responses taken leave neither acknowledged nor marked. It is printed
and counted as a timeout's round. Every other new round fails. At the end
of the test (``final_checks`` and ``final_checks_engine``) each engine's
TIMEOUTS must be at least the number of rounds
taken as a timeout's, and at least the number of its timeout passes of READ
and atomic resends (see the invariants above). The two counts are compared
apart, because one timeout can start both.

While the round is a go-back and every event that fits its first resend
is a go-back, or it is a timeout's round, every PSN it passes over between
two of its resends must be acknowledged by an ACK or response taken so
far, marked by a SACK range taken so far, or a READ or atomic that has had
a response. A READ re-request of a READ that has had a response can come
at any point of a round, because its last response or a timeout can draw
it, so it is left to the READ check and not ordered. The end of each final
check prints, for each engine, the rounds started by an event, those taken
as a timeout's, the READ re-requests and the timeout passes of READ and
atomic resends.

The check has these limits. A go-back whose last PSNs never leave is not
found, since only the PSNs between resends are checked. Where a round of
holes or a selective NAK fits, only the order of the round's resends is
checked. A round taken as a timeout's passes when the engine counted
enough timeouts by the end of the test, whichever QPs they came from.

Latency
=======

The bench measures both targets and compares them with the totals of the
latency derivation in *Geldrop-RDMA Architecture*, exactly. A latency of N
cycles means the second event is first seen N rising edges after the first.

.. list-table:: Latency checks
   :header-rows: 1
   :widths: 34 34 16 16

   * - Measurement
     - From, to
     - Derived
     - Target
   * - Inline send
     - Last ``DB_SQ_INLINE`` W beat accepted, to the first
       ``tx_axis_tvalid`` of its frame, context cached, engine idle
     - 26
     - at most 48
   * - Receive
     - Last receive beat of an in-order WRITE with ``ack_req``, to the first
       ``tx_axis_tvalid`` of its ACK, transmit idle
     - 29
     - at most 32

The derived figures are the totals of the unit figures in the architecture
document. The table there and the constants in ``tb_top_pkg`` change
together. A measurement that differs is a finding against the RTL or the
derivation, and neither is adjusted to the other. On the RTL, every inline
send sample measures 26 cycles, equal to the derived figure, in the last
run of ``make test`` at seed 1. Every receive sample measures 32 cycles,
equal to the figure derived with the ACK waiting for the packet's
translation (U12), in a CI-form run of ``latency`` at seed 1.

Selective recovery
==================

``sack_recovery`` measures the selective-recovery target. It sends the same
WRITE traffic twice from engine 0 at 4 KB MTU, first on a lossless link and
then with 0.1% of the frames dropped at random in both directions, with the
link paced to 200 Gb/s both times. Each QP writes messages of 256 KB round
robin into a ring of eight target buffers on engine 1, and no more than 128
messages are outstanding. A run is timed from the first doorbell to the
last completion. In both directions the link counts the payload bytes it
dropped and the payload bytes of every request frame that repeats a PSN the
QP had already sent. The QPs time out after 256 ticks of 64 cycles (see
"Timeouts at link rate"), and the lossless run must time out no QP and send
nothing again. A run that neither completes a message nor sends a frame for
100,000 cycles counts as stalled.

The sample (``+recovery_sample``) is 250 messages a QP on 16 QPs, 256,000
data frames a run, so that about 256 frames are dropped. The test fails
below 200. A run of the sample takes about 23 million cycles. The two runs
of a seed are separate processes, so every run of the sample can go side by
side. With ``+recovery_run=lossless`` the test runs only the lossless run
and prints its cycles. With ``+recovery_run=lossy`` it runs only the lossy
run, checks the dropped frames and the ratio, and prints its cycles.

You run the sample with ``make recovery``. It runs both runs for every seed
in ``SEEDS`` (default ``SEED``), each in its own folder under
``build/test``. The lossless run of the first seed builds the model, and the
other runs then go ``RECOVERY_JOBS`` at a time (default 2).
``dv/scripts/recovery.py``, which the target calls, checks every run and its
frames, divides the lossless cycles of each seed by its lossy cycles and
fails below 0.97. It takes ``--model`` to run on a model that is built
already, ``--runs`` to run only the lossless or only the lossy runs,
``--plusarg`` to add a plusarg to every run and ``--compare`` to compare two
logs.

The plusarg ``+ci`` selects the short form of the CI forms table, and
``+recovery_messages=N`` sets any other number of messages. Figures from a
short form are not the selective-recovery figures. Only the sample is
checked against the two targets. The regression form (16 messages a QP in
``make regress``) drops about 16 frames and the short form (``make test``)
about six, too few for a ratio of bytes, and the short form runs at 2% loss
where the targets are set at 0.1%. A loss that only a timeout recovers
costs the QP's timeout, a large part of a short run. Such a loss is a
resend that is lost again, since a hole is resent once per round, or the
last packet of a message, since no later packet draws an ACK that shows the
hole. At 2% loss a lost resend is 20 times as likely as at the target's
loss. Both shorter forms therefore print the figures with the note "short
form, not checked". They check that the traffic completed with every
message placed once and in order, that some payload was dropped, and that
the retransmitted payload bytes are at least the dropped ones, since every
PSN reached the responder once and was sent at least once more than it was
dropped.

.. list-table:: Selective-recovery figures
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Target
     - Last run on the RTL
   * - Retransmitted over dropped payload bytes
     - at most 1.5
     - not measured on this version
   * - Lossless cycles over lossy cycles
     - at least 0.97
     - not measured on this version

The paced link does not yet give valid figures for the sample. Its
receive side charges every beat as 64 bytes, while its transmit side
charges the bytes of each beat, so the link delivers a 4 KB WRITE frame
(4,174 bytes, 66 beats) about 1.2% slower than the engine can send it, and
an ACK (86 bytes, two beats) about 49% slower. In a run one way the delay
from port to port therefore grows by about 1.2% of the elapsed cycles
(1,150 cycles in every 100,000 in the lossless run of the sample at seed 1,
and the same in its lossy runs). The recovery of a hole waits for about
twice that delay, so from about 700,000 cycles on it outlasts a 256-tick
timeout, and beyond about 6 million cycles it would outlast the seven
retries of a QP. The link must charge the bytes of each beat on both sides
before the sample can stand for the target.

The sample was started at seeds 1, 2 and 3 with the plusargs of ``make
recovery`` on a development build (``dv/scripts/recovery.py --model``, the
three lossy runs and the lossless run of seed 1 side by side), on the link
as it is. On a machine shared with other builds each run simulated about
1,000 cycles a second, so a run needs about 6 hours, and its figures are not
in this document. The log of each run prints its progress every 1,000,000
cycles, and the last line of ``frames.txt`` in its folder gives the cycle
it has reached.

Both directions at link rate
----------------------------

``+recovery_ways=2`` sends the same traffic from 16 QPs of each engine, with
the sample's messages split between them (125 a QP each way). The link then
carries 256,000 data frames in about 11.6 million cycles. On this version
the form cannot measure the target. While an engine transmits at link rate,
it takes data frames from its receive port at only about 70% of line rate
(7.5 to 8 frames of 4 KB per 1,000 cycles each way, against 10.9 once the
other direction has ended), so the frames queue in the link and the delay
from one engine's transmit port to the other's receive port grows by about
0.3 cycles a cycle. With 3 messages a QP each way
(``+recovery_sample +recovery_ways=2 +recovery_messages=3
+recovery_run=lossless``, seed 1) it reached 83,000 cycles after 280,000
cycles. In the lossy runs of the sample at seeds 1, 2 and 3 the recovery of
a hole waits as long, so QPs of both engines reached their retry limit
(status 4) and both engines stopped sending between cycles 582,000 and
738,000. The interface specification requires the receive port to run at
full line rate (Receive and transmit streams). The engine limits it, and
the bench's memory model does not (see "Receive stalls at link rate").

Receive stalls at link rate
---------------------------

``+rx_probe`` counts, for each engine, the cycles in which the receive port
holds a beat back (``rx_axis_tvalid`` high and ``rx_axis_tready`` low). Each
such cycle takes the reason of the stage furthest down the receive path that
holds the blockage. The probe starts at the parser's event queue and follows
the full queue at each step: memory protection, the issue stage of pipeline A
or B, the execute unit that holds that pipeline's ready, and for pipeline A
the response sequencer's output queues and the placement and DMA write stages
behind them. It prints the histogram with the beats and frames taken every
``+rx_probe_window=N`` cycles (default 50,000). The probe reads the engine by
hierarchical name and no check depends on it.

The runs below are the lossless form with 3 messages a QP
(``+recovery_sample +recovery_messages=3 +recovery_run=lossless +rx_probe
+rx_probe_window=20000 +cycle_limit=200000``, seed 1, development build),
once with ``+recovery_ways=2`` and once one way. Both stop at the cycle
budget, and the figures cover cycles 20,000 to 180,000, after the QPs are
set up.

.. list-table:: Receive port from cycle 20,000 to 180,000
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Traffic
     - Frame bytes taken a cycle
     - Data frames per 1,000 cycles
     - Cycles held back
     - Held for pipeline B
   * - Both ways, engine 0
     - 33.3
     - 7.71
     - 29.2%
     - 98.0%
   * - Both ways, engine 1
     - 33.2
     - 7.69
     - 29.4%
     - 98.0%
   * - Engine 0 to engine 1, engine 1
     - 46.9
     - 11.10
     - 0
     - none

One way, engine 1 takes every beat the paced link offers (46.9 bytes a
cycle is 200 Gb/s at 533 MHz). Both ways, 98.0% of the held cycles of each
engine wait on pipeline B, whose execute stage is held because the send
scheduler's new-job queue is full. The rest is the parser and memory
protection queues draining (1.5%) and issue slots taken by other operations
(0.5%). No held cycle waits on placement, the DMA write ports or the AXI
write channels, so the host memory model (400 cycles, 32 writes
outstanding) is not the limit.

The cause is the execute ready of pipeline B, which is the AND of the send
scheduler's ready and the retransmission unit's ready. While the engine
transmits at link rate the scheduler keeps its new-job queue near full, and
its ready is low for most cycles. An ACK event from the parser executes only
in the retransmission unit, but it waits for the scheduler's ready as well.
Memory protection passes events in order, so the data events of pipeline A
queue behind the ACK, the parser's event queue fills and the port stops.
The ACKs themselves reach the requester late in this way, which is how QPs
of the lossy runs time out on packets that were not lost.

Timeouts at link rate
---------------------

The requester sets a QP's deadline when it assigns a PSN to a packet while
nothing is outstanding, and again when an ACK moves the oldest
unacknowledged PSN. The packet then waits for its payload and for the
packets ahead of it in the transmit path before it leaves the port, so a
timeout must cover that wait as well as the round trip from the port. With
the bench's default of 64 ticks (4,096 cycles), 16 QPs of 3 messages one way
(``+recovery_messages=3 +recovery_run=lossless +recovery_timeout_ticks=64
+recovery_trace``, seed 1) took 10 timeouts between cycles 6,918 and 9,589,
with 3 to 5 packets outstanding on each QP and no frame lost. Each
timed-out QP's oldest packet had left the port between 106 and 1,174
cycles before its timeout, about 4,400 to 5,000 cycles after the deadline
was set, and no port round trip exceeded 730 cycles. For three of the ten the
ACK of the oldest packet had reached engine 0's receive port 127 to 469
cycles before the timeout. The earlier version of the test, with the same
traffic and timeout, took 84 timeouts and sent 12 frames again over its two
runs, with port round trips of at most 1,750 cycles. With 256 ticks the
same lossless run took no timeout and sent nothing again (278,803 cycles).

At 64 ticks engine 0 also stopped sending after the ten timeouts. Its last
frame left at cycle 12,017, with PSNs assigned to every QP that never left
the port, and its QP commands no longer completed. The timeouts themselves
resent no frame. It is listed under Open points.

``+recovery_trace`` prints every timeout of either requester with its QP,
acknowledged PSN, next PSN and deadline, and the header of every frame an
engine takes from its receive port. The timeouts are read from the
retransmission unit's execute stage, so the trace is a study aid and no
check depends on it. ``+recovery_timeout_ticks=N`` sets the QPs' timeout.

Test plan
=========

.. list-table:: Tests
   :header-rows: 1
   :widths: 16 44 22 18

   * - Test
     - What it checks
     - Covers
     - Status
   * - ``write_basic``
     - One QP per framing (IPv4, IPv6, with and without VLAN) and MTU
       (1, 2 and 4 KB) writes from engine 0 to engine 1: 1 byte, MTU - 1,
       MTU, MTU + 1, 2 MTU + 7 and 3 MTU at unaligned addresses, a WRITE
       with immediate, inline WRITEs of 1 to 32 bytes from the doorbell,
       48 messages under one doorbell, traffic in the other direction, a
       PSN wrap, a doorbell read, one MSI for one CQ arm
     - Build order step one, inline doorbells, completions and events
     - Passes on the RTL (seed 1, CI form)
   * - ``write_stress``
     - Four QPs both ways with every AXI channel and stream stalled,
       transmit not ready mid-frame, receive gaps, drops, duplicates,
       reordering (now accepted into the responder's bitmaps), corrupted and
       MAC-error frames whose bytes are overwritten and never completed, CE
       marks, frames forged beyond the window
     - Link model requirement, invariants, window and resend rules, DR-03
     - Passes on the RTL (seed 1, CI form)
   * - ``rsp_seq`` (unit bench)
     - The sequence tracker against a model of the specification's
       classification, commit and ACK rules with its own bitmap per handle:
       out-of-order acceptance, hole fill and a run of 250 marked PSNs,
       duplicates found in the bitmap, a bad-CRC TAIL left unmarked, SACK
       ranges past four runs, holes on both sides of the PSN wrap, 264 QPs
       with holes against 256 bitmaps, the READ length limit, random
       traffic with backpressure and a reset in mid-traffic, and the
       receive WQE fetches and flushed receive entries its operations call
       for. Against a model of the responder's table it checks every
       request, release, flush and answer from a record handed to the
       responder, and every replay
       record written: READs and atomics in order and held behind a hole,
       duplicates on both sides of ``epsn``, an atomic still running, a
       fifth atomic taking over the oldest record, records cleared by
       ``oldest_psn``, 33 READs behind a hole with the last entry kept for
       ``epsn``, and an error that frees held entries. Its model also holds
       message-end records: a split message end ahead of ``epsn`` whose
       TAIL fails gives its record back, nine message ends behind a hole
       take the QP's eight records and the ninth is refused, and 32 QPs
       with eight message ends each leave one record of the 256 free and
       have exactly one refused, every held completion written in PSN
       order as ``epsn`` passes it. With one record left, a message end
       that would borrow a bitmap is refused in the execute stage, so it
       borrows nothing and leaves no accepted HEAD. Twelve READs behind a hole of one QP
       must leave eight held and four refused, and with four QPs at that
       limit the last entry is kept for a READ at ``epsn``. A request
       ahead of ``epsn`` that fails its region or length check must be
       dropped with no error, bitmap or NAK beyond one sequence NAK, with a
       bitmap held and without, and refused only when it arrives again at
       ``epsn``, with ``cum_psn`` acknowledging every request before it. In two failure
       storms the bench stands in for placement, holds the known ticket
       while 8 and then 64 QPs each take a ticket for a WRITE, and reports
       every translation as failed. Each QP must draw exactly one access
       NAK naming its WRITE's PSN with ``cum_psn`` one below it and no ACK
       covering it, every failure must send its error event, and
       RX_ACCESS_ERRORS must count one per QP. A WRITE refused for lack of
       list room draws a selective NAK and is sent again. A stream of 80
       WRITEs on one QP with no translation known must be refused only once
       59 or more tickets are not known, with one RX_DROP_RESOURCE per
       selective NAK, and must end with ``epsn`` past its last PSN once the
       translations are known
     - Responder bitmap pool, SACK ranges, the corner cases of the
       sequence wrap and an exhausted responder pool, DR-25
     - Passes on the RTL (seed 1, ``make test``)
   * - ``recv_queue`` (unit bench)
     - The receive WQE buffer alone: 11,300 WQE reads from eight QPs whose
       rings wrap, against a 400-cycle memory, returns in read order with
       the buffered ``addr``, ``len`` and ``lkey`` read back, all 64 entries
       taken, a slow pipeline A, read errors, and flush requests of QPs
       that a command took out of READY handed on ahead of fetched WQEs
     - Receive WQE prefetch, DR-04
     - Passes on the RTL (seed 1, ``make test``)
   * - ``recv_send`` (unit bench)
     - The sequence tracker with the receive WQE buffer: a doorbell that
       fetches four WQEs, back-to-back SENDs of 1 byte to 3 MTUs with and
       without immediate placed at their WQE's buffer with its ``lkey``, a
       fifth SEND that waits in a packet lane while its WQE is fetched and
       completes without a NAK, twelve back-to-back SENDs with split ones
       among them, an error while SENDs wait in a lane, an RNR NAK, a middle
       packet placed ahead of ``epsn``, an overrun with its remote-invalid
       entry and flushed entries, a doorbell flushed in error, then 384
       random SENDs on 16 QPs that share the buffer, sent again from the PSN
       of every NAK, with every packet placed exactly once, every completion
       in order and every buffer entry free at the end. Last, a receive WQE
       read with an error response moves its QP to error with an access NAK,
       the first flushed entry carrying DMA error. Then a flood of 20 SENDs
       issued ahead of every client operation, each handed to the completion
       writer within 3 cycles of its execute stage, and a MODIFY to ERROR
       that flushes six posted WQEs with no further operation of the QP.
       Then a ``PA_RELEASE`` on a QP that holds a bitmap, a message-end
       record and loaded WQEs, after which every responder pool reads full
       and nothing goes to pipeline B, and a MODIFY to RESET of a QP that
       holds the same, which gives them back at once and sends one
       ``PB_RELEASE``. Last, 40 WRITEs with immediate while the completion
       port is held, which fill the completion queue and stop pipeline A,
       and then no other operation. Once the port is free every completion
       is handed over, one a cycle, the last within 43 cycles (39 in its
       last run, ``make test TESTS=recv_send`` at seed 1). Then a SEND of two
       packets waits in a lane on QP 9 while its WQE is read, and the line
       turns to zeros before the WQE returns, as a failed fill leaves it.
       The lane must be freed, both packets dropped and counted for the QP
       state, the buffer entry freed, and a SEND after the line is written
       again must complete. Then a split and a FULL SEND end behind eight
       WRITEs with immediate that hold the QP's records must be refused
       with no ``head_accepted`` and no ``rq_end_held`` left in RSP, and
       must complete its WQE once when sent again after the hole fills. A
       SEND_LAST HEAD that only joins a lane between a replayed HEAD and
       its TAIL must not trip ``head_after_tail``. Last, a WRITE whose
       translation fails, with a WRITE with immediate behind it, must
       draw no ACK while the translations are unknown, no ACK or NAK that
       covers it, one access NAK naming it and a completion with the
       failure's status, also when the QP error of the retired packet
       executes first
     - SEND at the responder, receive-queue flush, pool release, drain of
       the completion queue, lane of a failed line, message-end refusal,
       commit held for translations
     - Passes on the RTL (seed 1, ``make test``)
   * - ``completion`` (unit bench)
     - The completion writer alone against a model of the CQ table: entry
       address, phase and content, wrap, drops and overflow on a full ring,
       one MSI per arm, doorbells and completions in one cycle, invalid
       CQs, the ticket fence, MSIs behind their entries' write responses,
       write backpressure, a reset in mid-traffic and a table write in the
       first cycle after reset
     - Completion queues, CQ doorbells and events
     - Passes on the RTL (seed 1, ``make test``)
   * - ``write_protection``
     - A bad rkey between two good WRITEs, a WRITE whose second packet
       leaves its region, a WRITE to a QP without the remote-write right:
       access and invalid-request NAKs, both QPs in error on both sides,
       error and flushed entries on both engines, a WQE posted after the
       error is flushed
     - Error state, DR-05
     - Passes on the RTL (seed 1, CI form)
   * - ``reset_traffic``
     - Engine 0 reset alone in mid-traffic. In the first cycle after
       release, a register read and write, a doorbell write and read, and a
       receive frame are presented: none is taken before INIT_DONE, the read
       returns INIT_DONE, the write takes effect, the frame waits for
       CONTROL.ENABLE. Engine 1's QPs that still wait for engine 0 time out,
       engine 0 is reloaded and new QPs run traffic to completion
     - Reset requirement
     - Passes on the RTL (seed 1, CI form)
   * - ``latency``
     - Eight inline WRITEs on a cached, idle QP, each giving one inline
       send and one receive measurement, checked exactly
     - Latency targets
     - Passes on the RTL (seed 1, CI form)
   * - ``parked_packets``
     - 32 responder QPs in one cache set receive small WRITEs at once, so
       misses, evictions and parked packets fill the miss entries and the
       pending pool. Each packet is accepted with its TAIL or dropped whole
       (no byte written twice), and every message completes through
       retransmission
     - DR-02, DR-17
     - Passes on the RTL (seed 1, CI form)
   * - ``ready_set_pin``
     - Four requester QPs of one cache set (engine 0 QPs 0x0A05 to
       0x0D05) stream 24 WRITEs of 4 KB each, and 2,000 cycles later a
       fifth QP of the set (0x0E05) posts one WRITE of 256 bytes. Its
       WRITE must land at least 2,000 cycles before the streams' last
       completion, and every message must complete within 400,000 cycles
     - DR-17, a miss in a set that the ready set holds
     - Fails, a known issue
   * - ``rate_cnp``
     - Four QPs with a backlog from engine 0, and the link marks CE on
       one request of one of them. Exactly one CNP must be sent and
       counted for it, and no other in the whole test.
       In each of the first three recovery periods the marked QP's bytes
       are checked against the bucket bound, and against its rate where the
       port leaves it room. The other QPs send more than the marked one,
       and every QP leaves ``rate`` 0 in its line.
     - Rate limiting, CNP cut, recovery
     - Passes on the RTL (seed 1, CI form)
   * - ``rate_share``
     - A QP paced at 128 bytes a tick beside a QP without a limit. The paced
       QP stays within its bucket bound and sends at its rate, and the other
       QP, measured on the link, loses no more than the paced QP's bytes
       against its rate alone.
     - Pacing deadlines, round robin past a paced QP
     - Passes on the RTL (seed 1, CI form)
   * - ``rate_regs``
     - Reset values and read-back of the RL registers, a QP held at its cut
       rate with RL_STEP 0, then RL_STEP raised in mid-traffic so the QP is
       unlimited again within one period
     - Limiter registers
     - Passes on the RTL (seed 1, CI form)
   * - ``rate_goback``
     - One CNP cuts a QP at 4 KB MTU to 2,048 bytes a tick with RL_STEP 0.
       The link holds the QP's ACKs while it sends 64 WRITEs of 4 KB, so
       its timeout sends all 64 again, and 32 new WRITEs follow. From the
       timeout to the QP's last frame the link must carry every resent and
       new WRITE, and no more bytes than RL_BURST plus the rate over the
       elapsed ticks and two more, plus one MTU
     - DR-47, charge of a go-back
     - Passes on the RTL (seed 1, CI form)
   * - ``throughput``
     - Two 4 KB WRITEs on each of 256 QPs from engine 0 with the
       400-cycle memory model and the link always ready. Payload bytes a
       cycle over 16,000 cycles after a 3,000-cycle start are checked
       against 46.9. Every transmit cycle of the window is counted as a
       payload beat, a header beat or an idle cycle, and an idle cycle
       takes the reason of the stage nearest the link that holds work it
       cannot pass on, or why no QP is ready. The test prints this
       histogram and the mean occupancy of each transmit resource. The
       same traffic then runs on 256 other QPs at 1 KB MTU, and its figure
       is printed without a target. A flood of one ACK per packet into
       engine 0 then measures the share of contended pipeline B issue
       slots that go to clients other than the parser.
     - Throughput target, DR-09
     - Passes on the RTL (seed 1, CI form). Its figures in an earlier run
       of ``make test`` at seed 1 were 60.4 bytes a cycle at 4 KB MTU,
       22.2 at 1 KB MTU and 32.9% of contended slots
   * - ``sack_random``
     - 20 QP pairs, 40 QPs, both ways, messages of 1 to 16,000 bytes at
       every MTU, with 1% loss, 1% duplication, 3% reordering, corrupted
       frames, forged frames beyond the window and 10% AXI stalls. Both
       links are paced at 200 Gb/s. With ``+unpaced`` each engine can offer
       about 51 bytes a cycle instead, above the line rate, and
       ``+no_stall`` turns the AXI stalls off. Besides the invariants, at
       least one ACK must carry a SACK range, and RX_DROP_NO_BITMAP must
       stay 0 because the pools are never short. The test prints for each
       receive port the bytes offered and taken a cycle, the cycles it was
       held back, the wait of frames in the link and the resends exempt
       from Rule RX-1
     - Invariants, link model requirement
     - Passes on the RTL at seeds 1 to 8, paced and with ``+unpaced`` (CI
       form). Paced, 0 to 2 resends a seed are exempt from Rule RX-1, and
       0 to 3 unpaced. Paced, each receive port is still held back in 28 to
       46% of its valid cycles, in runs of up to 902 cycles, and a frame
       waits 1,000 to 3,800 cycles in the link on average. While a frame
       waits, the port takes 27 to 35 bytes a cycle, and 28 to 33 with
       ``+no_stall``, below the 46.9 of the line rate at which the
       interface specification has the receive port run (section
       "Receive and transmit streams"). The host memory answers writes
       after 400 cycles in this test
   * - ``sack_wrap``
     - One QP from PSN 0xFFFFF8 with holes at 0xFFFFFA, 0xFFFFFD, 0x000001
       and 0x000004, one QP the other way from 0xFFFFFC with holes at
       0xFFFFFE, 0x000000 and 0x000003, then a 300-packet message with holes
       at packets 270 and 290. Each hole loses its first copy only. Every
       hole is recovered without a timeout, ACKs carry SACK ranges and
       RX_DROP_NO_BITMAP stays 0
     - Wrap with holes on both sides, DR-07
     - Passes on the RTL (seed 1, CI form)
   * - ``sack_timeout_ack``
     - One hole per QP, with the ACKs that fill it held in the link and
       released so that the first one reaches the context cache in a chosen
       cycle around the timer expiry of that QP. The bench watches the
       expiry and receive event inputs of ``gdr_ctx_cache`` and the
       deadline in REQ. A first QP calibrates both paths, then seven QPs
       aim at the expiry cycle and at one or two cycles either side. The
       ACK and the expiry must be presented in the same cycle at least once
     - Timeout meeting its ACK, DR-03, DR-06
     - Passes on the RTL (seed 1, CI form)
   * - ``sack_pools``
     - 288 QPs each way (264 with ``+ci``), each with two single-packet
       WRITEs. Every copy of each first PSN is dropped until the responder
       has answered the packet behind each hole with SACK ranges or a
       sequence NAK (``wait_answered``). Exactly 256 QPs each way must then
       have drawn SACK ranges and every other QP exactly one sequence NAK.
       RX_DROP_NO_BITMAP must be at least the number of QPs less 256, each
       requester must have borrowed 256 bitmaps as the ACKs show, and both
       free counts must read 0. Then four SACKed holes each way are filled
       with their ACKs held back, so the responder lends the freed bitmaps
       while the requester still finds its pool empty. RETX_FALLBACKS must
       reach exactly 4 on each engine, the requester must ignore the ranges
       of at least one ACK, the four freed bitmaps must go to four starved
       QPs, and no starved QP may draw a second sequence NAK.
       RX_DROP_NO_BITMAP must still rise and both pools must read 0 free.
       After the ACKs and holes are released every message lands once and
       completes in order, and every pool reads full. Every timeout of a
       held hole costs a retry, so the QPs' ``retry_limit`` is the longest
       hold the test's waits allow, in timeouts, plus four (ticks of 512
       cycles, 64-tick timeouts)
     - Both bitmap pools exhausted
     - Passes on the RTL (seed 1, CI form)
   * - ``sack_recovery``
     - Messages of 256 KB at 4 KB MTU on 16 QPs, the link paced to
       200 Gb/s: 125 a QP on 16 QPs of each engine with
       ``+recovery_sample`` (``make recovery``), 16 a QP from engine 0 in
       ``make regress``, and 4 QPs of 1 message at 2% loss with ``+ci``.
       The traffic runs once without loss and once with 0.1% random loss
       both ways. The lossless run must time out no QP and send nothing
       again. The sample must drop at least 200 data frames, its
       retransmitted bytes must be at most 1.5 times the dropped bytes, and
       its lossy run must take at most 1/0.97 times the cycles of the
       lossless one. The shorter forms print both figures and check only
       that retransmitted bytes are at least the dropped bytes
     - Selective-recovery target
     - Passes on the RTL (seed 1, CI form). The regression form was not
       run on this version. The sample one way had not finished when this
       was written, and both ways (``+recovery_ways=2``)
       its lossy runs reach the retry limit at seeds 1, 2 and 3 (see
       "Selective recovery")

.. list-table:: READ and atomic tests
   :header-rows: 1
   :widths: 16 44 22 18

   * - Test
     - What it checks
     - Covers
     - Status
   * - ``read_basic``
     - READs of 1 byte to 3 MTU + 5 at every MTU and framing, unaligned at
       both ends, from doorbells and inline doorbells, in both directions
       and next to the PSN wrap. READs whose source and target cross 4 KB
       and 2 MB page boundaries. Compare-and-swap hit and miss,
       fetch-and-add with a carry out of the low word, two atomics on one
       address. A WRITE followed under one doorbell by a fetch-and-add and
       a READ of the same bytes. A fenced WRITE over a READ's source.
       READs, atomics and WRITEs mixed under one doorbell. READs of 256 MTUs
       and of one byte more, which must take one and two requests and 256
       and 257 responses
     - READ and atomic operation, DR-12
     - Passes on the RTL (seed 1, CI form)
   * - ``read_loss``
     - A lost READ request, and one lost together with its first
       retransmission. A lost first, middle and last response of a
       5-response READ, two separate responses of one READ, and a lost
       response whose re-request is lost too. Reordered and duplicated
       responses, and a copy of a response that arrives while the next READ
       is outstanding, which must be counted in RX_STALE. A READ of 300
       MTUs and 77 bytes, then a short READ, under random drops,
       duplicates, reordering and corruption
     - DR-01, DR-11, DR-23
     - Passes on the RTL (seed 1, CI form)
   * - ``read_order``
     - A READ held behind a lost WRITE to the same bytes, first duplicated
       by the link, then sent again by the requester's timeout because the
       ACKs that mark it are lost. 33 READs with the first lost. A lost
       response while 300 later WRITEs close the window. A fenced and an
       unfenced WRITE, and a fenced and an unfenced fetch-and-add, over the
       bytes of a READ whose first response is lost
     - DR-13, DR-14, DR-15, DR-18, DR-21, PM-05
     - Passes on the RTL (seed 1, CI form)
   * - ``atomic_loss``
     - A lost fetch-and-add response answered from the replay record, with
       the responder counting the duplicate, and an atomic after it on the
       same word. Compare-and-swap hit and miss with their responses lost.
       Atomics duplicated by the link after their execution and during it.
       A copy of an atomic response that arrives while the next atomic is
       outstanding, counted in RX_STALE.
       Five atomics on one word under one doorbell with the first response
       lost. An atomic held behind a lost READ request and duplicated while
       held. A WRITE, a READ and an atomic whose ACKs are lost. Atomics on
       each side of the PSN wrap with the first response lost and the second
       duplicated
     - DR-01, DR-20, DR-23, PM-01, PM-04, PM-12, PM-13
     - Passes on the RTL (seed 1, CI form)
   * - ``atomic_replay``
     - Eight QPs in one responder cache set run four atomics each with
       every third atomic response lost and the responder's memory
       stalled, so atomics meet evictions while on AXI. Then 64 QPs run
       one atomic each and go idle, and another QP runs eight atomics
     - DR-16, DR-19
     - Passes on the RTL (seed 1, CI form)
   * - ``atomic_evict``
     - An atomic to responder QP 0x0131 whose memory holds each write
       response for 2,500 cycles, with the atomic response lost. In three
       rounds WRITEs to eight other QPs of the responder set turn the set
       over while the atomic waits, and in a fourth round the responder QP
       is destroyed 400 cycles after the atomic is sent. In every round the
       line in host memory must show the atomic's record valid and not
       done, the resend must be counted in RX_DUPLICATES, and the atomic
       must complete with one execution
     - DR-19, DR-24
     - Passes on the RTL (seed 1, CI form)
   * - ``atomic_write``
     - Eight fetch-and-adds on one QP, each followed under one doorbell by
       a WRITE of the same 8 bytes, first without and then with ``fence``.
       Every word must hold the WRITE's data
     - DR-46, a later WRITE over an atomic's word
     - Passes on the RTL (seed 1, CI form)
   * - ``read_error``
     - A requester QP moved to error by MODIFY while its READ responses
       are placed and the payload of a WRITE behind the READ is read, then
       a flushed READ. A responder QP moved to error while
       its READ data is read, so the requester reaches its retry limit. A
       responder QP reset with 31 READs held behind a lost one. Then every
       READ response entry must read free, and 8 READs on another QP behind
       a lost one, the most one QP may hold, must be held with none refused
     - QP in error with reads in flight, DR-22
     - Known issue since the transmit-order check keeps fewer waiting
       events (a resend steps back within a round with no event that the
       check accepts)
   * - ``read_corrupt``
     - READ responses damaged by the link: a bad CRC on the first, middle
       and last of five, a MAC error on a frame whose changed payload
       carries a good CRC, both at 1 KB and 4 KB MTU, one-response READs of
       up to three beats, and a damaged response whose re-request is
       damaged too. Each READ must be re-requested and its target must equal
       the model once it completes. An atomic response with a bad CRC and
       one with a MAC error must be answered from the replay record, with
       one execution each
     - Placement and commit of damaged READ and atomic responses
     - Passes on the RTL (seed 1, CI form)
   * - ``read_flush``
     - A requester QP moved to error while atomic results are written to its
       slow memory, and one whose last four READ responses the link holds
       back past the error, which must not be placed. A responder QP moved
       to error while four atomics run on its slow memory, each of which ran
       once or not at all, and one moved to error while a 256 KB READ
       streams. Entries complete in order, OK up to the first error entry,
       which takes the cut's status, and FLUSHED after it. No cut QP sends
       a request or response from 2,000 cycles after its MODIFY to the
       end, three timeouts later. A READ and an atomic of another QP then
       complete
     - QP in error with READs or atomics on AXI, DR-22
     - Passes on the RTL (seed 1, CI form)
   * - ``read_progress``
     - Two READs of 256 KB at 1 KB MTU under one doorbell on a QP with a
       2,048-cycle timeout and a retry limit of 1, nothing lost. Each
       streams at line rate for longer than two timeouts, with responses
       arriving throughout. Both must complete OK with no timeout and
       exactly two READ requests
     - DR-27
     - Passes on the RTL (seed 1, CI form)
   * - ``read_timeout_many``
     - Trials of one QP (4 in the CI form, 12 in the full form) at a random
       MTU with a 60-tick timeout, each ringing four to seven READs of 1
       byte to 3 MTUs with one doorbell. The link drops the first answer of
       two to five READs before the last, either all its responses or only
       the last one, and the last READ is answered whole, so its response
       acknowledges every READ before it. One timeout must re-request every
       incomplete READ: all READs complete, TIMEOUTS rises by exactly 1 and
       each lost READ is re-requested once
     - Timeouts, READ
     - Passes (seed 1, CI form)

The READ and atomic responder has a unit testbench, ``tb_read_atomic``, with
models of the translation port, the DMA (one read beat a cycle over both
clients, in order per client), the transmit buffer and the framer. It checks
every READ response byte for byte against host memory and every atomic
result against its own computation in dispatch order. Its cases are READs of
1 byte to 9,000 bytes at every MTU and across pages, re-request offsets,
atomics of both kinds on shared and separate words, a held atomic released
ahead of a READ of the same word, translation failures, a QP flushed with a
256 KB READ on AXI and held entries behind it, answers from replay records
beside the atomic engine's responses and dropped for a flushed QP, held
requests of a QP whose ``epsn`` stops, which put it in error after two to
three hold periods (2^13 cycles in the bench), and 200 random requests. It
also checks that no memory read leaves before its placement ticket and that
every entry and cell comes back. With a 400-cycle memory, 64 READs of 16 KB
at 4 KB MTU deliver payload on 97% of the cycles in its last run
(``make test`` at seed 1), against the 73% that 200 Gb/s needs.

The ``recv_send`` unit bench checks the responder's SEND path against
expected values it computes from the receive WQEs it posts, and the
``rsp_seq`` unit bench covers the responder's side of the wrap with holes
and of an exhausted pool. The reference model covers WRITE, WRITE with
immediate, SEND, SEND with immediate, READ and atomics.

.. list-table:: SEND, receive queue and flush tests
   :header-rows: 1
   :widths: 16 44 22 18

   * - Test
     - What it checks
     - Covers
     - Status
   * - ``send_basic``
     - SENDs of 1 byte to 3 MTU + 5 at every MTU and framing, with and
       without immediate, into receive buffers a little longer than the
       message. Messages as long as a buffer that straddles 4 KB pages.
       SENDs mixed with WRITEs and WRITEs with immediate on one QP under one
       doorbell. SENDs the other way across the PSN wrap. An empty SEND and
       SEND with immediate. Every receive completion carries the receive
       WQE's index, the byte count and the immediate, and no SEND is
       refused or NAKed on the lossless link
     - SEND placement and receive completions
     - Passes on the RTL (seed 1, CI form)
   * - ``send_loss``
     - Four QPs both ways, first with SENDs and SENDs with immediate of 1
       byte, MTU - 1, MTU, MTU + 1 and 3 MTU + 5, each followed by a WRITE
       of the same length, then with a random mix of SENDs, SENDs with
       immediate, WRITEs and WRITEs with immediate of 1 to 10,000 bytes.
       Every receive WQE is posted ahead of its SEND, and the link has 1%
       loss, 1% duplication, 3% reordering, corrupted and MAC-error frames
       and AXI stalls. A bad copy of a SEND may be placed and is overwritten
       by the good one
     - SEND under loss, DR-04
     - Passes on the RTL (seed 1, CI form)
   * - ``send_recv``
     - The bench sends SENDs itself, in place of a requester QP held in
       RESET on engine 0, so the responder is tested without the
       requester's SEND path: 1 byte to 3 MTU + 5 with and without
       immediate and a buffer across 4 KB pages, two SENDs in reverse order
       and a duplicate that is counted and not placed again, a SEND with no
       receive WQE (one receiver-not-ready NAK naming its PSN, no
       completion) sent again once the WQE is posted, a SEND longer than
       its buffer (invalid-request NAK, remote invalid request, the other
       receive WQEs flushed, a later one flushed too), and a QP moved to
       ERROR by MODIFY with four receive WQEs posted
     - SEND at the responder, RNR NAK, receive-queue flush
     - Passes on the RTL (seed 1, CI form)
   * - ``send_stream``
     - 32 receive WQEs posted and left to prefetch, then 32 single-packet
       4 KB SENDs under one doorbell with the link paced at 200 Gb/s. The
       bench takes each SEND's arrival and the first ACK that covers it
       from the responder's streams. No SEND may be resent or NAKed. Each
       SEND must be acknowledged within half a memory round trip of its
       arrival, within one round trip plus 100 cycles of the fourth SEND
       before it, or within 100 cycles of the SEND before it, whichever is
       latest, so no SEND waits a whole round trip for a receive WQE that
       could have been prefetched. The payload rate is printed
     - Receive WQE prefetch, DR-04
     - Passes on the RTL (seed 1, CI form)
   * - ``send_rnr``
     - A two-packet SEND with no receive WQE posted and a WRITE with
       immediate behind it, on a QP with an RNR delay of 32 ticks: the SEND
       is refused, sent again after the wait and refused again, and nothing
       completes. The receive WQE is posted after the second RNR NAK, and
       both messages then complete in order with no timeout. A
       single-packet SEND whose receive WQE never comes, on a QP with an
       RNR retry limit of 2: exactly three copies, three RX_DROP_RNR drops
       and three RNR NAKs, no timeout, status RNR retry limit exceeded, and
       the WQEs posted after it flushed. Every copy that follows an RNR NAK
       of the PSN leaves no sooner than the delay less one tick and no
       later than 257 ticks plus 2,000 cycles after the NAK
     - Receiver-not-ready wait, RNR retry limit
     - Passes on the RTL (seed 1, CI form)
   * - ``rnr_read``
     - A READ of 64 KB and behind it a SEND with no receive WQE, on a QP
       with an RNR delay of 150 ticks and a timeout of 16 ticks. The
       receive WQE is posted once the RNR NAK is seen. READ responses must
       still arrive after the NAK, the SEND must complete, and every copy
       that follows an RNR NAK must keep the wait bounds of ``send_rnr``
     - DR-45, READ responses during an RNR wait
     - Passes on the RTL (seed 1, CI form)
   * - ``send_msg_end``
     - Nine single-packet WRITEs with immediate with the first lost: the
       eight message ends behind it are held, none is refused and no
       timeout is needed. Nine single-packet SENDs with the first lost. 40
       QPs (33 with ``+ci``) with nine WRITEs with immediate each, every
       copy of each first message dropped until every QP has sent all
       nine, so 320 out-of-order message ends meet the pool of 256 records
       with one kept for ``epsn``. Some must be refused, each with one
       selective NAK, the pool must read one record free, and no QP may
       fail. After the holes open every message completes in order and
       every pool reads full
     - DR-14, message-end records
     - Passes on the RTL (seed 1, CI form)
   * - ``send_flush``
     - A responder QP with five receive WQEs, two used by SENDs, moved to
       ERROR by MODIFY: the other three are flushed in order, and so are
       the WRITE, SEND and WRITE with immediate and the two receive WQEs
       posted after the error. A SEND longer than its receive buffer: the
       receive WQE completes with remote invalid request, the other two
       are flushed, the requester gets the same status and flushes its
       next WQE. A SEND to a responder QP already in error is dropped
       without a NAK and reaches the retry limit
     - Error state, receive-queue flush
     - Passes on the RTL (seed 1, CI form)
   * - ``ctx_fill_error``
     - The fill of one responder QP's line answers SLVERR once, while six
       other pairs take WRITEs, SENDs and WRITEs with immediate both ways
       and a requester QP's timer expires in the failed line's set.
       STATUS.DMA_ERROR, CTX_ERR_STATUS.VALID and CTX_ERR_QPN are set and
       the context error vector gets one MSI. The waiting packet counts once in
       CACHE_DROP_MISS, every copy of the WRITE to the failed line is
       dropped as for RESET until its requester reaches the retry limit,
       and every other message completes, so no doorbell or timer expiry
       is lost. A second failed fill sets MORE with no second MSI. After
       VALID and DMA_ERROR are cleared, the line is written again and
       brought back by MODIFY, and the pair carries a WRITE with immediate,
       a SEND and a WRITE
     - Context errors, CTX_ERR registers
     - Passes on the RTL (seed 1, CI form)
   * - ``destroy_holes``
     - 16 pairs (8 with ``+ci``), six rounds (two with ``+ci``). In each
       round the lines are written again, three receive WQEs are posted
       at the responder, and every copy of each first PSN is dropped under
       a WRITE, a WRITE with immediate, a SEND with immediate and a WRITE.
       With the holes open both sides hold bitmaps, message-end records
       and receive WQE entries. Even rounds destroy both sides in READY
       and then move them to RESET, odd rounds move them to ERROR. Every
       timer then expires and both sides are destroyed. A last round
       without holes must complete, and every pool must read full
     - DESTROY and pool release
     - Passes (seed 1, CI and full form)
   * - ``write_imm_burst``
     - 256 single-packet WRITEs with immediate (64 with ``+ci``) on one QP
       under one doorbell, then nothing, with host memory answering
       writes after 64 cycles and the QP's context cached by a first
       WRITE. The bench takes each packet's last beat into the responder
       and the first AWVALID cycle of each completion entry the responder
       writes, pairs them in order, and requires every entry within the
       specification's 256 cycles of its packet
     - Receive completions drain without later traffic
     - Fails, a known issue
   * - ``qp_reuse``
     - A cached responder QP takes a 100-packet WRITE from PSN 4,900, which
       leaves its ``epsn`` at 5,000. Both QPs of the pair are moved to RESET
       by MODIFY, their lines are written again for a new connection that
       starts at PSN 4,900 once more, and MODIFY moves them to READY. The
       new 100-packet WRITE must be placed, with no packet counted in
       RX_DUPLICATES and memory equal to the model
     - DR-31, MODIFY out of RESET
     - Passes on the RTL (seed 1, CI form)
   * - ``recv_flush_race``
     - Four receive WQEs are posted and fetched and one SEND arrives. As
       soon as its ACK leaves, within about 300 cycles of the commit and
       before its completion is written, the responder is moved to ERROR
       by MODIFY, and a fifth receive WQE is posted. Each of the five WQEs
       must get exactly one entry, OK for WQE 0 and FLUSHED for the rest,
       counted in the completion queue in host memory
     - DR-32, receive-queue flush
     - Passes on the RTL (seed 1, CI form)
   * - ``recv_idle_qps``
     - Sixteen responder QPs post four receive WQEs each and then receive
       nothing. A stream of 24 SENDs of up to 3,000 bytes on a seventeenth
       QP must then complete
     - DR-33, shared receive WQE buffer
     - Fails, a known issue
   * - ``ctx_fill_read``
     - A 16-response READ loses all but its first three responses. Seven
       requesters of the same cache set evict its line, and the next fill
       of the line, taken by the QP's timer expiry, answers SLVERR. After
       the record is cleared, MODIFY reads the line from host memory and
       the send doorbell is rung again. The READ must complete, and a READ
       that completes OK must have every byte of its source
     - DR-35, commands on a failed line
     - Passes (seed 1, CI form)
   * - ``ctx_fill_set``
     - The fills of responder QPs 5, 261, 517 and 773, all of one cache
       set, fail one after another. Each fill is made to fail only after
       the one before has failed, and the WRITE that waited for it must be
       counted once in CACHE_DROP_MISS. CTX_ERR_QPN must keep QP 5 with
       MORE set, and a LOAD of each other failed QP must end with
       QP_CMD_STATUS.ERROR. A
       200-packet WRITE then goes to a healthy QP of that set, which must
       wait, and four WRITEs each to eight uncached QPs of other sets must
       complete within 150,000 cycles. The WRITEs to the failed QPs end
       with the retry limit. QP 5 is written again and brought back by
       MODIFY, after which every message completes
     - DR-36, failed lines of one set
     - Passes on the RTL (seed 1, CI and full form)
   * - ``recv_fill_fail``
     - A SEND from engine 0 QP 0x00C7 is held on the link until just after
       the receive doorbell of engine 1 QP 0x0147, so it waits in a packet
       lane while its receive WQE is read. Send doorbells of six engine 1
       QPs of the same set then evict the line, and its refill is made to
       fail. The SEND must draw no RNR NAK, and CTX_ERR_STATUS and
       CTX_ERR_QPN must report the failed QP. Both lines are then written
       again, MODIFY brings the responder back, and four SENDs and a WRITE
       must complete
     - DR-49, a waiting SEND on a failed line
     - Passes on the RTL (seed 1, CI form)
   * - ``small_stream_loss``
     - 1,000 WRITEs with immediate of 32 bytes on one QP with the link paced
       at 200 Gb/s, once without loss and once with message 100 lost. The
       lossy run must need no timeout and end at most 2,000 cycles after
       the lossless run's time. The goodput ratio is printed
     - DR-44, held message ends after a loss
     - Fails, a known issue
   * - ``rate_evict``
     - One CNP with RL_CUT 1, RL_STEP 0 and RL_MAX_RATE 24,832 limits a QP
       with ``timeout_ticks`` 8 to 97 bytes a tick. Six more 4 KB WRITEs at
       4 KB MTU then wait on the pacing wheel while four other QPs of its cache
       set post a WRITE every 700 cycles, and every WQE must complete
     - DR-34, pacing wait across an eviction
     - Passes (seed 1, CI form)

The responder tests in ``tb_tests_responder.svh`` take their cases from
the rules of the interface specification on commit, placement, page
tables, completions, receive drops and CONTROL. Each reads only the ports,
the registers, host memory and the frames on the link.

.. list-table:: Responder and receive-path tests
   :header-rows: 1
   :widths: 16 44 22 18

   * - Test
     - What it checks
     - Covers
     - Status
   * - ``rsp_atomic_gate``
     - 24 QPs, each round one to six messages a QP of WRITE or WRITE with
       immediate (1 byte to 3 MTU) and fetch-and-add or compare-and-swap on
       four words of the QP's own, with both memories answering in 20 to
       30 cycles. Then 3 QPs with the responder's memory at 100 to 400
       cycles, every channel stalling 40% of cycles and its transmit port
       ready 30% of cycles. Every round must complete, and a round that
       does not prints the state of both receive ports
     - Every request answered, ``rx_axis_tready`` low only while queues
       are full
     - Passes on the RTL (seed 1, CI form, and the full form at seeds 1 to 5),
       so it does not reproduce the stop of the receive port it was written for
   * - ``send_end_refused``
     - The WRITE at ``epsn`` is lost twice, eight message ends (zero to
       three SEND only, the rest WRITE with immediate) fill the QP's
       message-end records, and a SEND of two packets follows, so its
       SEND_LAST is refused with a selective NAK while its SEND_FIRST is
       accepted. In every other round the link delays the eighth message end
       so that it arrives between the SEND's two packets. The round's
       receive WQEs are posted 3,000 cycles ahead. The SEND must be placed
       and complete its receive WQE once
     - Commit, message-end records
     - Passes on the RTL (seed 1, CI form, and the full form at seeds 1 to 3),
       so it does not reproduce the dropped SEND it was written for
   * - ``write_page_invalid``
     - A region of four 4 KB pages whose third page-table entry has its
       valid bit clear, rewritten before use. On each QP a WRITE to a
       mapped page, then a WRITE only of 1 to 500 bytes at ``epsn`` into
       the unmapped page and a WRITE behind it. No ACK may cover the
       refused WRITE, an access NAK must name its PSN, its entry must have
       status 3, the next FLUSHED, and nothing may be written
     - Page table, NAK table
     - Fails, a known issue
   * - ``read_result_access``
     - READs of 1 to 2 MTU into a region without ``local_write``, each
       followed by a WRITE, and fetch-and-adds whose result page has a
       page-table entry that is not valid, each after a completed WRITE and
       followed by one. The READ or atomic must complete with status 2, the
       WRITE behind it FLUSHED, and no result may be written
     - Error state, local translation failure on a READ or atomic result
     - Fails, a known issue
   * - ``ram_read_data``
     - READs of 1 byte to 3 MTU on one QP at most 4 unanswered, 16 READs
       on two QPs at once, fetch-and-adds and compare-and-swaps 8 at a
       time, and a READ held behind a lost WRITE to the same bytes.
       QP_ERRORS must stay 0. It exists for the macro build (see "Macro RAM
       build")
     - READ and atomic responder on RAM read data
     - Passes on the RTL (seed 1, CI form). Fails on the macro build: engine 1
       QP_ERRORS reads 1 after the first two READ batches
   * - ``drop_qp_state_count``
     - Bench frames to a QP in RESET: ACK, CNP, READ response of three
       beats and atomic response, each with a bad CRC, a MAC error, and a
       length 8 bytes short of or past its IP length, must leave
       RX_DROP_QP_STATE unchanged. A whole ACK and READ responses of 3, 6
       and 17 beats must move it by exactly 1
     - Counters, sequence tracking at the responder
     - Fails, a known issue
   * - ``drop_runt_bound``
     - One-beat frames that end inside their headers: IPv4 frames of 34,
       38 and 57 bytes whose IP length matches the frame, a tagged IPv6
       frame of 61 bytes with payload length 0, and an untagged IPv6 frame
       of 64 bytes with payload length 10. Each must move RX_DROP_RUNT by 1
       and no other counter
     - Receive drops, ``DROP_RUNT``
     - Fails, a known issue
   * - ``enable_receive``
     - CONTROL written to 0 at the responder a few beats into a WRITE
       frame of one 4 KB packet. The frame must be taken to its last beat,
       and then no beat may be taken and ``rx_axis_tready`` must be low for
       1,000 cycles, until ENABLE is set again
     - CONTROL.ENABLE on the receive side
     - Fails, a known issue
   * - ``lane_head_order``
     - Each round posts 16 receive WQEs and 16 SENDs of 2 or 3 packets,
       each followed by a fetch-and-add and at random by a WRITE, with the
       responder's memory reads at 600 to 1,000 cycles, so SENDs wait in a
       receive-WQE lane while later packets and atomics of the QP join it.
       Every message must complete and no assertion may fire
     - Receive WQE lanes, checker of the responder's sequence
     - Passes on the RTL (seed 1, CI form). The full form at seed 3 ends in
       round 8 when ``head_after_tail`` of the responder's sequence checker
       fires

On this version ``read_basic``, ``read_loss``, ``read_order``,
``atomic_loss``, ``atomic_replay``, ``atomic_evict``, ``atomic_write``,
``read_corrupt``, ``read_flush``, ``read_progress`` and ``read_error``
pass, with memory equal to the model and every completion entry as the
model expects. A READ test ends at the first step whose completions do not arrive,
since the later steps build on it. These results come from one run of
``make test`` at seed 1 in its CI form.

Loop-back tests
---------------

The loop-back tests in ``tb_tests_loopback.svh`` turn on the loop-back
switch of engine 0 and leave engine 1 idle. Each QP pair has both QPs on
engine 0, so one engine is requester and responder at once, and its
transmit stops hold back its own ACKs and responses. Host memory answers in
100 to 400 cycles with 30% gaps on every ready and valid, and the transmit
port is ready in 60% of cycles, with stops of 100 to 1,500 cycles. Every
round posts six WQEs on each QP of every pair, of random kind and length
(one byte to three MTUs, with lengths next to each MTU multiple), with a
receive WQE posted ahead of every SEND. A QP gets no more WQEs while 24 of
its completions are owed. When nothing completes for 150,000 cycles while
completions are expected, the test fails with one line a QP of what it
still expects, the model's PSNs and the engine's TIMEOUTS, RETX_PACKETS and
QP_ERRORS. Every engine writes all loop-back completions into one CQ of
4,096 entries, so the test hands the entries back with ``DB_CQ`` as they are
written, and a nonzero CQ_OVERFLOWS fails it. At the end no QP may be in error, and the counters, memory,
pools and context lines are checked as in every test. You can change the
size with ``+loop_pairs``, ``+loop_rounds`` and ``+loop_max_len``, the
impairments with ``+loop_drop`` (per mille), ``+loop_ready`` and
``+loop_stall``, and the stop bound with ``+loop_quiet``. ``+loop_reads``
mixes READs, compare-and-swap and fetch-and-add into the WQEs.

.. list-table:: Loop-back tests
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - What it checks
     - Status
   * - ``loopback_pairs``
     - WRITE, WRITE with immediate, SEND and SEND with immediate both ways
       on each pair, lossless link
     - Passes (seeds 1 to 4, CI form, and seed 1, full form)
   * - ``loopback_pairs_loss``
     - The same with 2% of frames lost, so that go-back and selective
       recovery run on one engine
     - Passes (seeds 1 to 4, CI form, and seed 1, full form)
   * - ``loopback_many_pairs``
     - 16 pairs with READs and atomics mixed in, so that 32 QPs post
       receive WQEs into the shared receive WQE buffer
     - Passes (seeds 1 to 4, CI form). The full form failed before the CQ
       entries were handed back, because completions past the 4,096th were
       dropped as overflows

The requester's side of three of those corner cases is covered by the
retransmission unit testbench (``dv/unit/retx``, run by ``make test``). It
drives pipeline B's execute stage with a bench copy of REQ and checks the
jobs, confirm verdicts, completions and timer requests against a requester
model that keeps its own marks and pool count.

.. list-table:: Selective acknowledgment cases of the retransmission bench
   :header-rows: 1
   :widths: 30 55 15

   * - Case
     - Stimulus and check
     - Result
   * - ``retx_sack_marks``
     - Two SACK ranges resend exactly the holes below them, a repeated ACK
       resends nothing, marks on waiting holes make their confirms discard
       them, a hole above the round's end is resent alone, and a timeout
       resends only what is neither acknowledged nor marked
     - Passes
   * - ``retx_sel_nak_once``
     - A second selective NAK for one PSN, and one for a PSN a hole round
       covered, resend nothing until the timeout
     - Passes
   * - ``retx_sel_nak_alternate``
     - With a bitmap held, selective NAKs alternate between two PSNs above
       the marks, then come back to back. Each PSN is resent once, the
       timeout round resends every unmarked PSN, and PSNs sent after it are
       resent once each
     - Passes
   * - ``retx_sel_nak_alternate_reads``
     - With a bitmap held, selective NAKs alternate between two open READs.
       Each READ is looked up in the request table once
     - Passes
   * - ``retx_sel_nak_alternate_no_bitmap``
     - Without a bitmap, selective NAKs alternate three times between two
       PSNs, an ACK passes one of them, and after a timeout two new PSNs
       alternate twice. Each PSN is resent once per round
     - Passes
   * - ``retx_sel_nak_borrow_again``
     - Two PSNs above the marks are resent, the bitmap is given back at the
       highest mark and another is borrowed in the same round, and the
       same two PSNs are NAKed again. Neither is resent, and a third PSN is
       resent once
     - Passes
   * - ``retx_timeout_meets_fill``
     - With marks held, the timeout and the ACK that fills the holes run in
       consecutive cycles, in both orders. Nothing acknowledged is kept and
       the bitmap is returned
     - Passes
   * - ``retx_wrap_holes``
     - Holes on both sides of the PSN wrap are resent once each
     - Passes
   * - ``retx_pool_exhausted``
     - 256 other QPs hold every bitmap. SACK ranges start one go-back per
       acknowledged PSN, counted in RETX_FALLBACKS, and a freed bitmap is
       borrowed by the next ACK
     - Passes
   * - ``retx_ready_reserve``
     - With the job queue held, the hole expander fills it to the soft limit
       of 7 jobs and the execute stage stays ready
     - Passes
   * - ``retx_go_back_keeps_ready``
     - Two marked runs above a hole, then a sequence NAK go-back with the
       scheduler taking no jobs for 80 turns. The ready never falls, the job
       queue stays at the soft limit, an ACK marking PSNs ahead of the
       cursor is taken at once, and no marked PSN makes a job or passes its
       confirm
     - Passes
   * - ``retx_read_waits_for_response``
     - A READ and an atomic between WRITEs are held open by a bench model of
       the request table. A selective NAK of the READ's PSN and a timeout
       look it up instead of resending, the walker stops at the READ with
       everything acknowledged and leaves the QP idle, the timer stays
       armed, the READ's report completes the WQEs behind it in order, and
       the atomic's failed report gives its WQE the status and flushes the
       rest
     - Passes
   * - ``retx_lost_ack_after_read_responses``
     - The ACK covering a READ and an atomic is lost while both whole
       responses arrive. The responses acknowledge their PSNs, every WQE
       completes once both retire, and the timer is freed with no retry
     - Passes
   * - ``retx_read_request_lost``
     - A READ request is lost behind an acknowledged WRITE. The timeout's
       round looks the READ up exactly once and resends nothing, and the
       READ completes after its response and report
     - Passes
   * - ``retx_oldest_behind_open_read``
     - A WRITE and a READ are acknowledged while the READ stays open, and a
       sequence NAK goes back over the WRITEs behind it. Every go-back job
       carries the READ's PSN as ``oldest_psn``. Every job of every case is
       also checked never to carry an ``oldest_psn`` past the model's oldest
       unacknowledged PSN
     - Passes
   * - ``retx_drop_state_once``
     - A QP in RESET receives a long READ response (HEAD and TAIL), short
       frames with a bad CRC or a MAC error, and a whole ACK.
       RX_DROP_QP_STATE moves by 1 for the long response, by 0 for the
       damaged frames and by 1 for the ACK
     - Passes
   * - ``retx_round_waits_for_lookup``
     - A go-back and a hole round cross an open READ whose table walk the
       bench holds busy for 40 cycles after its lookup. The READ is looked
       up once, and no job of a later PSN is pushed before the walk ends
     - Passes
   * - ``retx_modify_kills_open_requests``
     - A QP with an open READ is taken out of READY. Its next operation
       kills the table's entries of the QP, and an operation without open
       requests kills nothing
     - Passes
   * - ``retx_read_completion_opcode``
     - WRITE, READ, fetch-and-add, WRITE and compare-and-swap WQEs complete
       in order. A bench model of the table holds the three retired
       requests, and each OK entry carries the opcode the bench gave its
       request (0x04, 0x06, 0x05), the WRITEs 0xFF. Every held request is
       taken once
     - Passes
   * - ``retx_hole_skips_open_read``
     - A READ is lost ahead of five READs the responder marks, and a WRITE
       behind them is lost too. The hole round sends only the WRITE's job
       and looks the lost READ up, and the timeout's round looks it up again
       and sends no job for any open READ
     - Passes
   * - ``retx_read_progress_clears_retry``
     - A READ at the oldest PSN times out once. A whole response of a later
       READ leaves ``retry_count`` at 1, and one of the oldest READ clears
       it and moves the deadline, while ``oldest_psn`` stays at the READ
     - Passes
   * - ``retx_modify_error_flushes``
     - A MODIFY to ERROR while a READ waits open and a retired READ is held.
       The next operation sets ``error``, kills the open request with the
       held one kept, and flushes up to the producer: the WQEs before the
       open READ OK (the held READ with 0x04), the open READ's WQE and the
       rest FLUSHED
     - Passes
   * - ``retx_rnr_wait``
     - An RNR NAK across the PSN wrap starts a wait of ``rnr_delay`` ticks.
       SACK ranges, a sequence NAK, a selective NAK and a second RNR NAK
       during the wait resend nothing, and an early expiry re-inserts the
       entry at the end of the wait. Each wait ends in a round from the
       refused PSN that skips the marked PSNs, with no timeout counted and
       ``retry_count`` kept. With ``rnr_retry_limit`` 2 the third RNR NAK in
       a row gives the refused PSN's WQE status 7 and flushes the rest
     - Passes
   * - ``retx_rnr_count``
     - With ``rnr_retry_limit`` 1, an RNR NAK that moves the acknowledged
       PSN counts from 0, an ACK past the refused PSN ends the wait with
       nothing sent, RNR NAKs naming an acknowledged or unsent PSN start no
       wait, and the second RNR NAK without progress fails the QP
     - Passes
   * - ``retx_flush_after_error``
     - A doorbell of a working QP completes nothing. After an
       invalid-request NAK, each later doorbell flushes exactly the WQEs it
       adds, in order, also with CFG ``state`` ERROR, while a repeated or
       older producer index, a refresh and a doorbell in RESET flush nothing
     - Passes

The request table testbench (``dv/unit/read_req``) drives ``gdr_read_req``
with random READ and atomic requests on eight QPs, responses in any order,
duplicates, stale generations, bad CRCs, lookups, kills and placement
errors, and checks its placement requests, reports and re-requested ranges
against a reference model. Every cycle it also probes a random QP and
checks the probe answer against the model's open and held requests. A
placement of a killed request may leave as a drop, and then no done is
expected for it. Its phase "completion hold" allocates the last request of
a READ, a fetch-and-add and a compare-and-swap with their WQE opcodes and
checks that each stays held after its OK report, that the completion
lookup finds it only by its own QPN and WQE index with that opcode, that
the first request of a split READ is freed at once, that a job probe finds
an open request but not a held one, and that a held
request is freed by its completion, kept by a kill that comes with a flush
run and freed by one that does not. A directed
phase kills a QP while a response's HEAD is open and its writes are done,
and checks that the entry stays taken until the TAIL. The phase "completed
atomic" sends lookups of a fetch-and-add after its result is accepted,
while the result is written and again once the atomic is held, and checks
that neither walks a range, that a job finds the held atomic not open and
that the range check finds the result. The phase "ranges held" stops the
range port while twelve lookups of incomplete requests arrive, then a
response that completes one of them and the last response of a READ whose
other responses are missing. Each must be taken within 64 cycles, and
every range, the deferred ones included, must follow once the port is
free. A deferred walk reads a newer bitmap, so the bench accepts ranges out
of trigger order as long as each lies inside an expected one. The phase
"deferred walks in lookup order" runs first. It posts twelve atomics on one
QP, stops the range port for the first eight lookups, frees it as the last
four arrive, and requires the twelve ranges to leave in the QP's PSN order.

The model acknowledges a complete request through a probe of a live QP
shortly after it completes, as pipeline B would, and expects the table to
keep an entry until then. Three directed phases cover the open-response and
acknowledgment rules. "Interleaved QPs" places the HEAD and TAIL of other
QPs' responses, and a FULL, between one QP's HEAD and TAIL, and every
request completes. "Failed request kept" fails a READ's write and checks
that the request still answers a job probe after its report, keeps its
entry, and closes only when its QP is killed. "Resend unacknowledged" holds
the acknowledgment back from a complete READ and atomic, checks that a job
probe still finds both, that a lookup of each gives one range of the whole
request which passes the open and range checks, and that their ACK frees
them. The bench also checks that no range waits while the table reports no
walk in progress.

The placement testbench (``dv/unit/placement``) sends ``gdr_placement`` 600
requests of the table: READ responses of 1 byte to 4 KB at any cell offset
and host address, many across a 4 KB page, atomic results at aligned and
unaligned addresses, stale responses to drop, and one request in ten under
a key that fails translation. Its models answer translations in order,
take write data only behind its request and answer writes after 2 to 40
cycles under random backpressure. It checks every placed byte in host
memory, one done per placed request in order with OK or local access
error, that every cell is freed exactly once, and that no placement ticket
or QP error comes from these requests. The WRITE path through the same
unit is covered by the two-engine tests.

The DMA testbench (``dv/unit/dma``) gives each of the nine clients 48 reads
and 48 writes of 1 byte to 4 KB, each inside one page and most at
unaligned addresses. Its AXI slave interleaves read bursts of different
IDs, answers one page in seven with SLVERR (on the middle beat of a read)
and runs four phases of 3,000 cycles: full speed, address and data
channels stalled 60% of cycles, slow clients, and responses held 97% of
cycles so the 64 reads and 32 writes outstanding are reached. It checks
every read beat (data, ``last`` and the error from the flagged beat to the
end of the burst) and every write done in each client's request order,
the bus rules of every address (aligned start, 64-byte beats, INCR, no
page crossing), WLAST on exactly the burst's last beat, the outstanding
limits, and every written byte in host memory.

The ACK generator testbench (``dv/unit/ack_gen``) sends 1,500 requests in
each of four phases, about half of them immediate ACKs, NAKs and CNPs and
the rest coalescing arms, with the tick count crossing its wrap. The
coalescing time is 0 (acts as 1), 5, 20 and 2 ticks, and the framer and
pipeline A refuse up to 80% of cycles. The bench arms only while it holds
one of the 64 timer credits and checks that the queue fills. It checks
every descriptor and its ACK extension in request order, every flush in
arming order with its QP and arming tick and never before the coalescing
time, every credit returned, and the ACK, NAK and CNP counter pulses.

The completion writer testbench (``dv/unit/completion``) drives
``gdr_completion`` alone against a reference model of the CQ table. From
each CQ's configuration, entries written, consumer index, arm and overflow
flag, the model expects the address, phase and content of every entry,
every drop and the MSIs of every vector. The two request sources may be
taken in either order, so an entry must match the oldest open request of
one of them for its CQ. The DMA model takes write data only behind its
request and answers in order after 12 cycles, or after 2 to 150 cycles at
random. The bench checks that a fenced entry is issued only once
``place_done_ticket`` has passed its ticket, and that the MSI of a CQ event
is issued after the responses of every entry issued before the event and
of every entry its CQ had taken. The raise of a failed context fill is
counted only, because it waits for no entry. The cases are single entries
on rings of 2 to 256 entries, 300 requests from each source back to back
with CQ doorbells and vector raises at the same time (with fixed and
random write latency), a ring of four entries wrapped five times, a full
ring whose drops are counted and raise its vector once, an arm followed by
a completion, an arm with entries unconsumed, a doorbell presented in the
cycle of a completion (an arm on an empty ring, and a consumer index that
frees one slot of a full ring), older consumer indexes, an arm while an
entry waits for its ticket, a doorbell and a completion for an invalid CQ,
200 requests per source with AW and W ready in 25% and 30% of cycles, a
write error response, and a reset in mid-traffic followed by a CQ table
write presented in the first cycle after reset. You run it with
``python3 dv/scripts/run_tests.py completion``. It passes in ``make test``
at seed 1. Rows M040 to M042 of the mutant table were judged from the
bench's log while its older consumer index case still failed, which made
``dv/mutants/run.sh`` report them as killed whatever they did. The ticket
fence, full-ring and phase checks failed on them, each before that case
ran.

Two one-line faults were tried by hand on a copy of the RTL, outside the
drawn mutant table. Rotating every atomic result to lane 0 in
``gdr_place_mover`` fails the placement bench on its unaligned atomics, and
letting the completion walker pass open requests in ``gdr_retx_exec`` fails
``retx_read_waits_for_response``.

The context cache testbench (``dv/unit/ctx_cache``) checks failed fills
in two ways. Its memory model answers a read with SLVERR at random (3% of
reads in the fill-error phase) or on a chosen QP, and the bench's own
record of those reads tells which QPs must run on a zero line in RESET and
which count each pipeline must see. Every operation must execute in
arrival order, on a failed line exactly while the bench expects one, no
failed line may be written back, and each failed read must be reported
once with its QPN. Like software, the bench answers each report with a
DESTROY or a MODIFY. The directed case ``ctx_fill_error_loses_nothing``
parks three operations of each pipeline and a HEAD and TAIL behind a fill
that fails. It checks that all eight run, that CACHE_DROP_MISS counts
seven (the packet once), that the miss entry and the pending entries are
free afterwards, that the line stays failed while five other QPs of its
set are loaded, that DESTROY
drops it without a write-back, that a failed MODIFY read refuses the QP
but keeps its RSP, and that a MODIFY of the failed line reads the whole
line and brings the QP back. The case ``ctx_fill_error_counts_packets``
parks a HEAD and TAIL on each pipeline and a FULL behind a failing fill and
checks that the three packets add exactly three to CACHE_DROP_MISS.

The case ``ctx_failed_set_drops_packets`` fails the fills of four QPs of
one set and then sends 40 packets to a fifth QP of that set. All 40 must
be dropped at HEAD and counted in CACHE_DROP_MISS, with no pending entry or
miss entry taken. After a DESTROY of each failed line the fifth QP must
load. The case ``ctx_modify_out_of_reset`` runs a cached QP, moves it to
RESET with a MODIFY that must read CFG only, writes the whole line again
with other RSP and REQ counts and issues a second MODIFY. That MODIFY must
read the whole line, and the operations after it must see the new counts.
Both cases pass at seed 1 (``ctx_cache``).

The directed case ``ctx_parser_flood_share`` of the same testbench offers
2,000 ACK events on pipeline B back to back while the scheduler's port and
the timer wheel's port each hold 300 operations that wait without a break,
and the execute stages are ready in 70% of cycles at random. Over the
slots that both the parser and a client want, the clients must take at
least one in four and at most 30%, the parser must never take more than
three in a row, and every client operation must issue. With the earlier
arbitration, a fixed reserved cycle in four, the parser took runs of up to
22 contended slots and the clients 24.2%, so the case fails. With the
count of parser slots it passes with 600 of 2,397 slots (25.0%) and runs
of at most three (``make test``, ``ctx_cache``, seed 1).

The case ``ctx_place_error_passes_full_acks`` of the same testbench holds
``rspseq_ctx_exec_ready`` low, as a full ACK queue does, and offers 20 of
placement's write errors (``PA_ERROR`` with ``ERR_AUX_NAK_SPARE``) on a
cached QP together with 8 packets and 20 error events of the retransmission
unit, then 20 more write errors on an uncached QP, so that they replay
after their fill. Every write error must execute within 600 cycles, while
no packet and at most one retransmission error may issue. With the earlier
readies none of the 40 write errors executes, so the case fails. It passes
at seed 1 (``ctx_cache``).

The sequence tracker testbench (``dv/unit/rsp_seq``) gives random error
events the ``ERR_AUX_NAK_SPARE`` bit at random, and its model expects the
access NAK of such an event only while the ACK queue holds at most
``OUT_DEPTH - FREE_MIN`` entries at execute. Its directed case "write
errors with the ACK queue full" holds every output, sends 40 acknowledged
WRITEs until the execute ready stays low (25 ACK entries wait for their
tickets), and then sends four write errors on other QPs. All four must
execute without a NAK and leave their QPs in error, and once the outputs
open every other answer must match the model. It passes at seed 1
(``rsp_seq``).

The case ``ctx_atomic_done_passes_full_acks`` of the cache testbench holds
``rspseq_ctx_exec_ready`` low and offers 20 atomic-done events
(``PA_ATOMIC_DONE``) on the port of the READ and atomic responder together
with 8 packets of the same QP. Every event must execute within 600 cycles
while no packet issues. With the earlier readies none executes, so the
case fails. It passes at seed 1 (``ctx_cache``).

The sequence tracker's directed case "write errors flushing receive queues
behind a held completion" holds placement's published ticket behind a
WRITE with immediate, so its completion blocks the completion queue and
the walk of flushed receive WQEs. It then sends 120 write errors on QPs
with four posted receive WQEs each. All 120 must execute within 2,500
cycles, and once the ticket is published every flushed WQE must complete as
the model expects. Without the flush queue's reserve 30 of the 120
execute, so the case fails. With it all 120 execute and 115 flushes wait
in the queue. It passes at seed 1 (``rsp_seq``), and the tracker's
checker asserts that the flush queue is never written full. The random
traffic of this testbench issues atomic-done events on
``rspseq_ctx_spare_ready`` as the cache does.

The pacing wheel testbench (``dv/unit/rate_pace``) drives
``gdr_rate_pace`` alone with a tick every four cycles and a fire port that
is ready three cycles in four. It checks that 40 deadlines within the
wheel fire at or up to two ticks after their tick, that deadlines already
passed fire within four ticks, and that deadlines more than 63 ticks ahead
fire between 56 and 66 ticks after their insert, from the wheel's last
position.

The ready set testbench (``dv/unit/sched_ready``) drives
``gdr_sched_ready`` alone with three busy QPs and one limited QP, and a
client port that takes one turn every 50 cycles, as pipeline B does while
the new-job queue is full. In each of 20 rounds the limited QP is released
some cycles after its packet ended, and its turn must be taken at most 120
cycles later (two places of the new-job queue and 20 cycles). A second case
names a slot for eviction before its WQE lands, and its one turn must be
taken at most 120 cycles after the landing. On the ready set of commit
532e016 the released turn waited 147 to 187 cycles and the
victim's 245, and both cases fail. With the release queue and the short
turn queue the worst released turn waits 98 cycles (``sched_ready``, seed
1).

Two further cases evict a stopped QP whose REQ still wants a turn, as that
of a QP moved to RESET does. In the first the QP is reported stopped before
the eviction request, and in the second while its slot waits for a packet.
The flush must come at most 20 cycles after the request or the stop, and
no turn or poke for the QP may enter the turn queue in the 232 cycles after
the flush. On the ready set that waited for such a slot, the first case is
flushed 4,100 cycles after its request, a poke for the QP follows 33
cycles after the flush, and the checker's ``stopped_not_waited`` assertion
fails. Both cases pass on the mended ready set (``sched_ready``, seed 1).

The rate limiter testbench (``dv/unit/rate_limiter``) has a case for the
holes of a recovery round. In each of 16 rounds a limited QP takes a fresh
grant for a new 4 KB packet and then resends one to eight holes, each
charged one MTU of 1,024 bytes through ``gdr_rate_charge`` as the
retransmission unit charges a confirmed resend. The charge must hold every
packet, the grant's level must equal the bench's model of the bucket, and
the slot must be released once, at the first tick at which that level is
above 0. The case passes at seed 1 (``rate_limiter``).

The scheduler testbench (``dv/unit/send_sched``) models the retransmission
unit's broadcast of the acknowledged PSN. Its case "retransmission
acknowledged at the framer" holds the framer's retransmission port, lets a
resend be confirmed, and then acknowledges its PSN. The test passes when the
resend is never offered and its cells return to the free list. With the
check at the head of the queue removed, the case fails.

The case "doorbells of 256 QPs at once" posts two 4 KB WRITEs on each of
256 QPs and rings each QP's doorbell once, with 400-cycle memory and 70%
ready at the bench's ports. For this case the bench models the context
cache: an operation for a QP whose line is not cached is parked while the
line is filled in 450 cycles, at most 16 fills run at once, and parked
operations replay in order. The WQE buffer of 256 entries and the fetch
queue therefore fill while doorbells still arrive. The case passes when
every QP sends both WRITEs. It passes at seed 1 (``send_sched``), also
without the poke rule of the ready set, so it does not reproduce the QPs
that send nothing in ``throughput``.

The same testbench sends READ and atomic WQEs against a model of the
outstanding-request table, which offers an entry in most cycles and
expects one local target per entry taken. The expected requests are
computed from the WQEs and the MTU by the bench itself.

.. list-table:: READ and atomic cases of the scheduler testbench
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Checks
   * - READ requests
     - A READ of 300 MTUs and 5 bytes leaves as two requests, an empty READ
       as one, and a WRITE behind them follows. Each request has the next
       PSN, its entry's tag, ``ack_req``, no payload, the READ extension
       and an entry with the right length, last response index and start.
   * - READ without a free entry
     - With no entry offered for 2,400 cycles the READ waits without an
       error and leaves once an entry is offered
   * - atomic window
     - Of six atomics four leave. The fifth leaves only after the oldest
       unacknowledged PSN passes the first, the sixth after the next ACK.
   * - READ and atomic re-requests
     - Two READ ranges and an atomic leave under their original PSN and
       tag with the range in the extension, take no PSN and write no
       target. A range of a QP in error is dropped.

All four pass at seed 1 (``send_sched``).

Three more cases of the scheduler testbench cover the transmit order and
CONTROL.ENABLE. In "retransmission ahead of later packets of its QP" a
retransmission is queued and two inline WRITEs of the same QP are posted
after it, and the retransmission must reach the framer first although its
WQE is read again. In "range behind a retransmission of its QP" a READ
range is asked again after a WRITE retransmission of the QP, and the range
must leave after the retransmission's confirm. In "ENABLE cleared" two
WRITEs and an inline WRITE are posted while the bit is 0, and the doorbells
must be taken and nothing sent for 2,400 cycles, then everything sent once
the bit is 1. The receive parser testbench clears ENABLE on beat 3 of a
64-beat frame, which must still be taken whole, with ``rx_axis_tready`` low
for the next 40 cycles and the next frame received normally. Its frames
that end inside their UDP or base transport header are counted as
``DROP_RUNT``.

Error, QP command and order tests
---------------------------------

These tests drive many QPs through the error state, QP commands and lossy
READ traffic at once, and check completions, counters, memory and pools
from the model.

.. list-table:: Error, QP command and order tests
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - What it checks
     - Status
   * - ``error_storm``
     - 24 QPs of engine 0 (64 in the full form) for each of four causes
       move to error at about the same time: retry limit (peers moved to
       ERROR first, retry limit 1, timeout of 4 ticks), access NAK (a bad
       ``rkey`` on the second WRITE), the responder's protection check (bad
       ``rkey`` or a WRITE past the region's end) and MODIFY to ERROR, while
       eight pairs keep writing both ways. Completion statuses and data come
       from the model, QP_ERRORS, RX_ACCESS_ERRORS and NAK_TX are checked
       exactly, TIMEOUTS and RX_DROP_QP_STATE as minimums
     - Passes (seed 1, CI and full forms)
   * - ``error_storm_loopback``
     - The same with the peers on engine 0 in loop-back mode
     - Known issue
   * - ``recv_fail_many``
     - Groups of 4 and 8 responder QPs (4, 8, 16 and 32 in the full form)
       each send one WRITE only of 1 to 500 bytes into a page whose
       page-table entry is not valid. Engine 1's receive port is closed
       while the WRITEs leave, so they arrive back to back. Every QP must
       draw exactly one access NAK naming its WRITE's PSN with ``cum_psn``
       one below it, no ACK covering it and no other NAK, and nothing may
       be written. RX_ACCESS_ERRORS and NAK_TX must equal the number of QPs
     - Passes (seed 1, CI form)
   * - ``recv_fail_burst``
     - 16 and then 64 responder QPs (groups of 16, 64, 64 and 16 in the
       full form) each take one WRITE only into a page whose page-table
       entry is not valid, each followed on the wire by a good WRITE of
       another QP, all let in back to back through the closed receive port.
       Every failing QP must draw one access NAK naming its WRITE's PSN
       with ``cum_psn`` one below it and no ACK covering it, and nothing may
       be written. Every good WRITE must be placed and acknowledged.
       RX_ACCESS_ERRORS, NAK_TX and QP_ERRORS of engine 1 must equal the
       number of failures
     - Passes (seed 1, CI form)
   * - ``access_nak_cum``
     - One responder QP takes WRITEs at p, p+1 and p+2, where p+1 fails
       the region check (a bad ``rkey`` or a WRITE past the region's end).
       Four forms: back to back, one idle cycle before p+2, p+2 absent, and
       p as the last packet of a two-packet WRITE. p must be acknowledged
       by an ACK or by the NAK's ``cum_psn``, exactly one access NAK must
       name p+1 with ``cum_psn`` p, and engine 1's memory must match the
       model after every case
     - Passes (seed 1, CI form)
   * - ``place_error_flood``
     - Two waves of 8 responder QPs (four waves of 16 in the full form),
       each holding one posted receive WQE, take a WRITE whose translation
       fails in placement while 8 pairs keep writing both ways. Every
       failing QP must reach the error state at both ends with its error
       entries and one access NAK, every traffic WQE must complete,
       RX_ACCESS_ERRORS and each engine's QP_ERRORS must equal the
       failures, no transmit port may be silent for 10,000 cycles while
       traffic runs and no receive beat may be held for 2,000 cycles. DMA
       write errors are not injected, because the model does not predict
       their outcome
     - Passes (seed 1, CI form)
   * - ``sched_error_fetched``
     - 40 QPs (TIMER_TICK 16, ``timeout_ticks`` 50, retry limit 1,
       ``sq_log_size`` 3) whose peers are in ERROR ring eight WRITEs each,
       the last seven fenced, and must all reach the retry limit (WQE 0
       status 4, the rest FLUSHED). A fresh QP whose peer answers then
       rings four WRITEs, which must be sent and complete within 40,000
       cycles. The full form runs three such rounds
     - Passes (seed 1, CI form)
   * - ``sched_error_fetched_loopback``
     - 58 looped-back pairs with ``timeout_ticks`` 4 and retry limit 1 each
       post a WRITE, a SEND, a READ and a WRITE with immediate both ways.
       Which QPs reach their retry limit is not known ahead, so the model
       keeps only entry order and the statuses OK, FLUSHED and 4, and the
       test counts every QP's requester entries in the CQ. All four must
       be written. The full form runs three rounds of new pairs
     - Passes (seed 1, CI form)
   * - ``error_assert_loopback``
     - 12 looped-back pairs (36 in the full form) send WRITEs, SENDs and
       READs both ways over a loop that loses 1% of frames, with memory at
       100 to 400 cycles and gaps. Two pairs of three are then moved to
       error together by MODIFY to ERROR, a WRITE with a bad ``rkey``, or a
       WRITE or READ with a bad ``lkey``. Open WQEs of those pairs may end
       OK or with the status of the error, and every other outcome comes
       from the model. The test fails on any assertion of the bound
       checkers
     - Passes (seed 1, CI form). It has not been seen to reach the
       assertions it aims at
   * - ``destroy_holes_rounds``
     - 16 pairs with every copy of each pair's first PSN dropped, then
       rounds of DESTROY in READY, MODIFY to RESET or ERROR and DESTROY.
       After each round's last DESTROY every free-count register of both
       engines must read its reset size
     - Passes (seed 1, CI and full form)
   * - ``destroy_inflight``
     - DESTROY in READY and MODIFY to RESET of QPs with 4 KB READs in
       flight, held atomics, SENDs parked behind receive WQE reads and
       fetched receive WQEs, with the responder's memory at 2,000 cycles,
       then reuse of the same QPNs for one READ, atomic, SEND and WRITE each
     - Passes (seed 1, CI and full form)
   * - ``retx_order_random``
     - Random go-back runs of one QP cycling a 3-packet WRITE, a READ and a
       fetch-and-add (10% of requests and 3% of answers lost, a peer that
       NAKs at each ``epsn``). The PSN of the traced QP may go back on the
       wire no more often than NAK_RX plus TIMEOUTS rose
     - Passes (seed 1, CI form)
   * - ``retx_wire_order``
     - One QP cycling a 3-packet WRITE, a READ and a fetch-and-add at 1 KB
       MTU, with one first copy of PSN +2 or +4 (+0 to +5 in the full form)
       lost, against a peer without SACK ranges that keeps what arrives out
       of order and NAKs once, or at each ``epsn``. A sequence NAK (exactly
       one from the peer that NAKs once) and no timeout must recover the
       loss, no RNR NAK may come, and NAK_RX must rise by the NAKs that the
       link delivered, selective NAKs included. The resends must form one go-back
       round that starts at the lost PSN and climbs in PSN order up to the
       first new PSN, and every PSN outside that round leaves once. The
       round may pass over PSNs that an ACK covered before their resends
       were chosen, and the transmit-order check fails it if it passes over
       any other
     - Passes (seed 1, CI form)
   * - ``order_late_payload``
     - Three QPs (eight in the full form) post 32 WQEs each (64), WRITEs of
       one to three packets with READs and atomics between them, while
       every read of the requester's host memory takes 300 to 1,000
       cycles. Nothing is lost, so first copies must leave in PSN order and
       RETX_PACKETS, TIMEOUTS and NAK_RX must not move
     - Passes (seed 1, CI and full form)
   * - ``loopback_set_acks``
     - An engine looped back to itself holds 12 QPs (24 in the full form)
       of one cache set, paired among themselves, and every QP rings one
       WRITE of up to 3,000 bytes in each of three rounds (eight), with
       ``timeout_ticks`` 256. No PSN may leave again after an ACK covered
       it, also where Rule RX-1 exempts the resend, because a held request
       delays an ACK by far less than the timeout. A request dropped at
       HEAD for want of a miss entry costs a timeout, which is allowed
     - Known issue
   * - ``wire_order_goback``
     - One QP cycling a 3-packet WRITE, a READ and a fetch-and-add (30
       WQEs, 1 KB MTU) loses the first copy of one of its first six PSNs,
       each of the six in turn, against a peer without SACK ranges that
       keeps what arrives out of order and sends one sequence NAK. The full
       form runs the six losses again with a link delay of 400 cycles.
       First copies must leave in PSN order, and the traced requests are
       split into rounds, a round opening at a resend that steps back or
       follows first copies. Each round must climb in PSN order, so no PSN
       leaves twice in one round. The loss must draw exactly one sequence
       NAK, no RNR NAK, no timeout and one round that forms one go-back
       from the lost PSN, and NAK_RX must rise by the NAKs that the link
       delivered. The peer refuses READs and atomics beyond eight ahead of
       ``epsn`` with selective NAKs. They name PSNs inside the round, so
       none of them may be sent alone
     - Passes (seed 1, CI form)
   * - ``wire_order_random``
     - Four QPs (16 in the full form) post the same mix at once with a
       timeout of 80 ticks, 10% of requests and 3% of answers lost, and a
       peer that sends a sequence NAK at each ``epsn`` and no SACK ranges.
       The traced QP may have no more rounds on the wire than NAK_RX plus
       TIMEOUTS rose, and no request may leave more than 64 transmit-idle
       cycles after an ACK covered it unless Rule RX-1 exempts it
     - Passes (seed 1, CI form); the full form fails (known issue)
   * - ``sched_set_stream_acks``
     - Eight QPs (12 in the full form) of cache set 0x4D stream 8 WRITEs
       of 4 KB each (32) at 4 KB MTU, with ``timeout_ticks`` 256 and
       nothing lost. No request may leave more than 64 transmit-idle cycles
       after an ACK covered it unless Rule RX-1 exempts it, and no frame may
       be sent again nor a timeout taken
     - Passes (seed 1, CI form)

Refusal and reuse tests
-----------------------

The tests in ``tb_tests_refuse.svh`` check that a refusal belongs to the
refused request and that a retired QP can be used again.

.. list-table:: Refusal and reuse tests
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - What it checks
     - Status
   * - ``access_nak_hole``
     - An engine looped back to itself sends six WRITEs of one QP pair,
       the fourth (p+5) refused by the responder (a wrong key tag, a page
       whose entry is not valid, or a READ to a QP without
       ``remote_read``), with the first copy of p lost, or p to p+4, or p
       and p+5. The WQEs before the refused one must land and complete OK,
       the refused one must get its status with a NAK naming p+5 and
       cum_psn p+4, and the later ones FLUSHED
     - Known issue (the invalid-page case)
   * - ``access_xlate_hole``
     - An engine looped back to itself at 4 KB MTU sends three WRITEs of one
       QP pair and then a request that passes its checks at HEAD but fails
       its translation in a page whose entry is not valid: a WRITE into the
       page, a 4 KB WRITE packet that starts in the valid page below it, or
       a READ from it. The first copy of p is lost, or every packet before
       the failed one in the second case. Nothing of the failed request may
       be written (the valid page included), the WRITEs before it must land
       and complete OK, one access NAK must name the failed PSN with
       cum_psn one below it (at or above it for the READ, which runs only
       once ``epsn`` has passed it), and the two later WQEs must complete
       FLUSHED. One round in the CI form, three in the full form
     - Known issue
   * - ``qp_retire_reuse``
     - One QP sends twelve WRITEs to a peer that answers nothing, is moved
       to RESET, destroyed 16,500 cycles later and written again for
       reuse, in two rounds (four in the full form). Its line must not be
       read between the DESTROY and the reuse doorbell, and the four new
       WRITEs must complete OK with no resend or timeout
     - Passes (seed 1, CI form). It failed on commit fc3dfff

Pipeline stop tests
-------------------

The tests in ``tb_tests_loops.svh`` fill the queues that sit between the
engine's context pipelines and check that the engine never stops for good.
Every posted WQE must be sent and complete, or its QP must time out. Each
wait (``loops_wait``) fails and ends the test when no beat leaves either
transmit port and no completion entry is written for 66,200 cycles while
the model still expects completions. That bound is four timeouts of 200
ticks at a tick of 64 cycles plus ten of the longest transmit stops. A
failure prints each engine's TIMEOUTS, RETX_PACKETS, QP_ERRORS, ACK_TX and
NAK_TX, the state of the ports and every completion still expected. The
cycle budget of the test ends a run that keeps moving without completing.
Where a test slows a transmit port, the port is ready in 60% of cycles and
stops for 100 to 1,500 cycles at a time.

.. list-table:: Pipeline stop tests
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - What it checks
     - Status
   * - ``dma_error_storm``
     - 48 responder QPs on engine 1 (128 in the full form) take two WRITEs
       each in every round, rung back to back, while engine 1's memory
       answers writes in 300 to 900 cycles and its transmit port is slowed,
       so that the ACKs of many QPs wait together. In each of four rounds
       (eight) three more QPs (four) send a good WRITE and then a WRITE
       into a page whose physical range answers every write with SLVERR.
       Each such QP must end in error at both ends, its WRITEs may complete
       OK up to the first that takes status 3, or 4 where the responder
       sends no access NAK, and later ones are flushed. Every other WRITE must complete
       OK. QP_ERRORS of each engine must equal the failing QPs, STATUS
       must not report DMA_ERROR, and every pool must be full at the end
     - Passes (seed 1, CI form); the full form fails (known issue)
   * - ``rnr_storm``
     - 32 QPs (96) with ``rnr_delay`` 64 ticks send two SENDs each to empty
       receive queues while engine 1's transmit port is slowed. Engine 1
       must send at least one NAK a QP within 12,000 cycles, and then the
       receive WQEs are posted. Every SEND must complete OK, in two rounds
       (four), with no QP in error
     - Passes (seeds 1 to 3, CI form)
   * - ``read_slow_host``
     - 16 QPs (48) post four READs each (eight) of up to 6,000 bytes, with
       a WRITE ahead of every second one, while the responder's memory
       answers reads in 1,500 to 3,000 cycles and stalls 30% of cycles,
       and engine 0's transmit port is slowed. ``timeout_ticks`` is 1,000,
       so its wait allows four times the quiet bound. Every READ must
       complete with the responder's bytes, with no QP in error
     - Passes (seed 1, CI form). It failed the transmit-order check at
       seeds 1 to 3 on commit fc3dfff, and seeds 2 and 3 were not run
       again
   * - ``doorbell_set_storm``
     - Six QPs in each of the 256 cache sets, 1,536 in all, ring one WRITE
       each back to back, so that every set has more QPs waiting than
       ways. One round (three). Every WRITE must complete OK
     - Known issue (seeds 1 to 3, CI form)
   * - ``write_error_reads``
     - 16 QPs (48) post three READs of up to 8,000 bytes and three atomics
       each, rung ahead of one WRITE on each of 24 other QPs (64), while
       engine 1's memory answers reads in 1,500 to 3,000 cycles and writes
       in 300 to 900, and its transmit port is slowed. In each of three
       rounds (four) three QPs (four) fail by DMA write errors as in
       ``dma_error_storm``. The failing QPs must end as there, every READ
       and atomic must complete with the responder's bytes, and both
       engines' QP_ERRORS must equal the failing QPs. The wait allows four
       times the quiet bound
     - Known issue (seeds 1 to 3, CI form). No stop was seen
   * - ``write_error_recv``
     - 16 QPs (48) send three SENDs each (four), alternately with
       immediate, into receive WQEs posted for them, while in each of three
       rounds (six) three QPs (four) fail by DMA write errors and two
       responder QPs (four) are moved to ERROR by MODIFY, each with 24
       receive WQEs posted, so that many receive WQEs wait for their flush
       at once. Engine 1's memory answers writes in 300 to 900 cycles and
       its transmit port is slowed. Every SEND must complete OK at both
       ends, every receive WQE of a failed QP must be flushed, QP_ERRORS
       of engine 0 must equal the QPs failed by write errors and that of
       engine 1 those and the modified QPs
     - Passes (seeds 1 to 3, CI form). The full form is a known issue
       (seed 1), with no stop
   * - ``atomic_table_fill``
     - 24 QPs (64) post six operations each (eight), two atomics for every
       READ of up to 4,000 bytes, rung back to back in two rounds (three),
       while engine 1's memory answers both reads and writes in 1,500 to
       3,000 cycles and its transmit port is slowed, so that the READ
       response table fills while atomics wait for their write responses.
       Every atomic and READ must complete with the model's values, with no
       QP in error. The wait allows four times the quiet bound
     - Known issue (seeds 1 to 3, CI form, and the full form at seed 1).
       No stop was seen
   * - ``set_confirm_storm``
     - 16 QPs (24) of cache set 0x5A on both engines, with
       ``timeout_ticks`` 32, WRITE both ways while 20 of 1,000 frames from
       engine 0 and 10 of 1,000 from engine 1 are lost, and engine 0 rings a
       second batch 1,500 cycles after the first, in two rounds (four), so
       that confirms of evicted QPs, retransmission turns and doorbells
       meet in one set. Then four QPs (six) in every cache set ring one
       WRITE each in two waves 1,000 cycles apart, while one QP a set
       WRITEs back from engine 1 and engine 1's transmit port is slowed, so
       that bursts of ACKs arrive during the doorbells, in one round
       (three). Every WRITE must complete OK, with no QP in error
     - Known issue (seeds 1 to 3, CI form). The full form stops for good
       in the doorbells on every set (seed 1)

The three mixes that once stopped the requester are covered by
``retx_hole_many_qps``, ``retx_goback_mix`` and ``loopback_pairs``.
``retx_goback_mix`` and ``loopback_pairs`` pass at seeds 1 to 3 in their
CI form. ``retx_hole_many_qps`` passes at seed 1 and fails at seeds 2 and
3, a known issue. The full forms were not run.

Macro RAM build
---------------

The synthesis flow builds the engine with ``GDR_ASAP7_MACROS``, which puts
ASAP7 SRAM and register-file macros in place of the behavioural arrays
behind ``gdr_ram_1r1w``. ``make test-macros`` builds the two-engine bench
the same way, with the models of the macros in ``dv/models``, in
``build/macros``, and runs every two-engine test in its CI form on it.
``TESTS`` narrows the list, ``JOBS`` sets the number of simulations run at
once, and ``TOP_OPTIONS`` adds build options, for example
``TOP_OPTIONS="+define+TB_ONLY +define+TB_WITH_RESPONDER"`` for a shorter
build that holds only the tests of those files.

On commit fc3dfff ``make test-macros``, run by ``make regress`` at seed 1,
passed 75 two-engine tests, among them every READ and atomic test and
``ram_read_data``, and failed none but the listed known issues.

``make test-macros`` is not part of CI. CI already takes about 50
minutes on 6 cores (2,957 s on commit fc3dfff), past the half hour it
aims at on 8 cores, and a second two-engine build with its simulations
would add to that and put the two hours on 2 cores at risk. ``make regress`` runs it after the full forms.

Mutations
=========

Each mutation below is a one-line fault the named test is expected to
catch. The list guides the mutant draws and has not been run as such. The
drawn rows are in ``dv/mutants/table.tsv``, each applied to a copy of the
RTL by ``make mutants``, and the README gives the result of their last run.
Rows M027 (placement), M028 (DMA) and M030 (ACK generator) were first
run with ``write_basic``, which builds the whole two-engine bench for each
row. They now name the ``placement``, ``dma`` and ``ack_gen`` unit benches,
which kill them, so ``make mutants-ci`` builds no two-engine model.
A row whose test is ``eqy`` names no test. Its mutated module is instead
proved equivalent to the original by eqy, as one partition with a SAT depth
of 3, and the row then counts as caught.

.. list-table:: Expected failures
   :header-rows: 1
   :widths: 60 40

   * - Mutation
     - Expected to fail
   * - ``ack_req`` cleared on the last packet of a message
     - ``latency`` (no ACK), ``write_basic`` (completion late, watchdog)
   * - The last packet of a message carries MTU bytes instead of the rest
     - ``write_basic`` (memory outside the target written)
   * - Placement ignores the unaligned head strobes
     - ``write_basic`` (unaligned addresses)
   * - A packet with a bad CRC is committed
     - ``write_stress`` (corrupted bytes stay in memory)
   * - The confirm check of a retransmission removed
     - ``write_stress`` (acknowledged packet sent again)
   * - The window compare one PSN wider (``d`` up to 256 accepted)
     - ``write_stress`` (forged frame placed into the canary buffer)
   * - A duplicate older than ``epsn`` placed again
     - ``write_stress`` (byte written more often than allowed)
   * - SACK ranges counted from ``cum_psn`` instead of ``epsn``
     - ``write_stress`` (ACK covers PSNs never delivered)
   * - The requester completion written before the last ACK
     - ``write_stress`` (entry without its message)
   * - Access NAK handled as a plain ACK
     - ``write_protection`` (status OK instead of remote access error)
   * - Error bit written to one side only
     - ``write_protection`` (line shows one error bit)
   * - A dropped HEAD whose TAIL still commits
     - ``parked_packets`` (acknowledged packet never placed)
   * - Register slave ready before INIT_DONE
     - ``reset_traffic`` (first read returns INIT_DONE 0)
   * - One extra register stage in the ACK generator
     - ``latency`` (receive latency one cycle over the derivation)
   * - Phase bit not toggled at the ring wrap
     - ``write_basic`` when its CQ wraps (not yet sized to wrap)
   * - A duplicate atomic older than ``epsn`` executed again instead of
       answered from its record
     - ``atomic_loss`` (fetch-and-add result applied twice)
   * - A duplicate of a held READ executed at once
     - ``read_order`` (READ returns the bytes from before the lost WRITE)
   * - An atomic's read issued before the earlier WRITE's write responses
     - ``read_basic`` (fetch-and-add misses the written value)
   * - A re-request for the whole READ instead of the missing range
     - ``read_loss`` (response re-requested after it arrived)
   * - Held READ response entries kept after a MODIFY to RESET
     - ``read_error`` (entries not free, or READs refused, after the reset)
   * - Compare-and-swap writes on a miss with the swap value
     - ``read_basic`` (slot holds the swap value)
   * - The atomic window compare reversed, so atomic ``k + 4`` leaves
       while atomic ``k`` is incomplete
     - ``send_sched`` (six atomics sent with none complete)

Open points
===========

* Every top-level test runs against the RTL in ``make test``. A test that
  fails for a known reason is in the known-issues list with that reason.
* A sequence NAK that arrives while a recovery round is running acts only
  as an ACK, but the ports do not show when a round ends at the
  requester, whose cursor can pass the last PSN of the round well before
  that packet leaves. The transmit-order check therefore keeps every
  sequence NAK as an event that can start a round until a later event
  starts one, and only requires the round to start at its ``nak_psn``.
* A first copy can get its PSN before a round starts and leave while the
  round's resends leave, and the ports do not show when the PSN was given.
  The check keeps first copies in PSN order among themselves and does not
  order them against the resends of a round. Only ``retx_order_random``,
  ``retx_wire_order`` and ``order_late_payload`` check the merged order of
  one traced QP.
* Rule RX-1 gives no exception for READs, while the READ section of the
  interface specification re-requests the missing ranges when the last
  response has arrived and the Timeouts section re-requests an incomplete
  READ below the acknowledged PSN. The bench exempts both from Rule RX-1,
  the first by the last response that arrived and the second only as a
  timeout's pass counted against TIMEOUTS.
* Rule RX-1 makes no claim while a request received ahead of the ACK
  waits for the responder's pipeline, which the ports do not show.
  ``tb_check_resend`` exempts a late resend only when a request was
  unanswered at the covering ACK and the requester's receive port was held
  back after it, as described below the link model invariants, and it
  does not model context misses.
* In a send WQE the immediate (bytes 32 to 35) overlaps inline payload
  (bytes 32 to 63), so an inline WRITE with immediate is not defined. The
  tests do not use it.
* ``byte_len`` and ``imm`` of flushed and error entries are not given, so
  the bench does not compare them.
* A receive WQE holds one buffer. The specification gives no scatter
  list, so the SEND tests spread a message over pages, not over several
  buffers.
* In a send WQE ``ssn`` (bytes 36 to 39) overlaps inline payload, so an
  inline SEND is not defined. The tests do not use it.
* The responder entry of the receive WQE in use when the responder finds
  an error (status 3 or 5) may carry 0xFF, as the requester's error entries
  do, or the SEND opcode, as the table of responder entries can be read.
  The bench accepts both.
* The free-count registers read a value a few cycles old, so a test
  compares them only when the traffic that changes them has paused.
* While an engine transmits at link rate, its receive port takes about
  70% of line rate, because an ACK event waits for the send scheduler's
  execute ready although only the retransmission unit executes it (see
  "Receive stalls at link rate"). No test in ``make test`` carries traffic
  both ways at link rate, so none shows it.
* The specification does not say whether ACKs of one QP leave in the order
  their ``cum_psn`` was taken, so the bench does not require ``cum_psn`` to
  grow from one transmitted ACK to the next.
* A recovery round ends when the cursor reaches ``round_end``, and any
  later ACK that still shows a hole starts a new one. The specification
  does not say whether a hole whose resend is still on its way is sent
  again in the new round, which bears on the selective-recovery target.
* With timeouts shorter than the time from PSN assignment to ACK,
  ``sack_recovery`` at 16 QPs of 3 messages one way
  (``+recovery_messages=3 +recovery_run=lossless
  +recovery_timeout_ticks=64``, seed 1) leaves engine 0 sending nothing
  after cycle 12,017, following ten timeouts that resent no frame, while
  the same traffic at 256 ticks completes (see "Timeouts at link rate").
  The Timeouts section of the interface specification promises a round
  from the oldest unacknowledged PSN for every timeout, and a late timeout
  but never a lost one. The test's own forms use 256 ticks, so no test in
  ``make test`` shows it.
* The paced link charges whole beats on its receive side and bytes on its
  transmit side, so its queue grows by about 1.2% of the elapsed cycles
  under 4 KB traffic one way (see "Selective recovery"). Every long test
  on a paced link sees the same growth.
* The Timeouts section of the interface specification does not say how
  long a packet can wait between the assignment of its PSN, which sets the
  deadline, and the port. At 4 KB MTU the wait reached about 5,000 cycles
  at the start of traffic on 16 QPs.
* ``sack_timeout_ack`` counts an ACK and an expiry as meeting when both are
  first presented to ``gdr_ctx_cache`` in the same cycle. The cache then
  takes the receive event first, so the two handshakes are one cycle
  apart.
* Whether a compare-and-swap that misses writes its unchanged value back is
  not given, so the bench allows one write or none.
* A READ "may return" the data of a later unfenced WRITE of its QP. The
  ordering table gives a re-request as an example, while the review
  finding limits it to the re-requested range. The bench accepts the old or
  the new value in every byte of the READ and reports how many bytes hold
  the new data.
* When a QP is cut by an error while its READs run, the READ targets may
  hold any part of the data, and the bench does not compare them.
* The specification gives no bound on how long frames queued before a QP
  enters the error state may still leave, so ``read_flush`` allows 2,000
  cycles after the MODIFY before it requires silence.
