# Geldrop-RDMA

Geldrop-RDMA is a reliable-connection RDMA transport engine for one 200 Gb/s
Ethernet port, written in SystemVerilog for a single 533 MHz clock on ASAP7
with a 512-bit datapath. It serves 65,536 queue pairs through a 1,024-entry
context cache, carries its own transport over Ethernet II, 802.1Q, IPv4 or
IPv6 and UDP with a CRC-32 trailer, and places payload into host memory
cut-through. The specification is in `doc/interface.rst`, the
microarchitecture in `doc/architecture.rst`.

This version runs RDMA WRITE (with and without immediate), SEND (with and
without immediate), READ, compare-and-swap and fetch-and-add end to end
between two engines. It acknowledges selectively at both ends with a pool
of 256 bitmaps on each side, holds out-of-order message ends in a pool of
256 message-end records, limits the rate of each QP from the CNPs it
receives, waits out receiver-not-ready NAKs, flushes both queues of a QP in
error, and keeps a QP whose context fill fails refused and reported until
software resets it. It meets the throughput target at the top level. Some
selective-acknowledgment, context-error and design-review tests still fail,
one of them on a hang, each for a reason listed under "Known issues" below. The section "Not built in
this version" of `doc/interface.rst` says what the engine does when asked
for what is missing.

## Features

- Receive parser at one header a cycle, with every drop reason counted, and
  a 512-bit-per-cycle CRC-32.
- Context cache: 1,024 slots, 4-way, two read-modify-write pipelines with
  forwarding, non-blocking misses with 16 miss entries and a pending pool of
  256, accept-or-drop at HEAD, write-back on eviction, QP commands.
- Responder sequence tracking over a 24-bit PSN window of 256: out-of-order
  packets accepted into a pool of 256 bitmaps of 256 bits, duplicates found
  against ePSN and the bitmap, ePSN moved over marked runs by a pipelined
  find-first, ACKs with up to four SACK ranges, and a sequence NAK when the
  pool is empty.
- Cut-through placement with byte strobes and 4 KB splitting, commit at TAIL
  only with a good CRC and no MAC error, placement tickets that hold
  completions behind earlier payload.
- Coalesced ACKs, NAKs and CNPs.
- Per-QP token buckets cut by CNPs and recovered in steps, with the
  arithmetic pipelined beside pipeline B and a pacing wheel that releases
  limited QPs at their deadlines.
- Send scheduler with inline and fetched WQEs, round robin over a ready set,
  segmentation at 1, 2 and 4 KB, PSN assignment, timer entries.
- Retransmission: cumulative ACK, go-back on a sequence NAK, SACK marking
  in a pool of 256 requester bitmaps with each hole resent at once and once
  per recovery round (also across the PSN wrap), selective NAK once per
  round, go-back when the pool is empty (counted in RETX_FALLBACKS), confirm
  before a retransmission leaves, every retransmission charged to the rate
  limiter at its confirm, SACK ranges broadcast to the transmit side so that
  a waiting retransmission they cover is withdrawn, timeouts and the retry
  limit, error flush, completion walker.
- Memory protection: 1,024 regions with keys, bounds, rights and domains,
  512-entry translation cache for 4 KB and 2 MB pages with eight page-table
  reads in flight.
- READ, compare-and-swap and fetch-and-add at the requester: one PSN and
  one entry of the 64-entry outstanding-request table (`gdr_read_req`) per
  request, READs split at 256 MTUs, an atomic window of four, responses
  placed cut-through in any order and committed after their CRC and MAC
  checks, the oldest unacknowledged PSN held at the oldest incomplete
  request, missing ranges asked again under the original PSN and tag, the
  WQE opcode in READ and atomic completion entries, and a whole response of
  the oldest request counted as progress for the timer.
- READ and atomic responder (`gdr_read_atomic`, handed its requests by the
  sequence tracker): 32 response entries with one kept for the request at
  ePSN, at most 8 entries per QP ahead of ePSN, READs ahead of ePSN held
  until ePSN passes them, responses of one MTU at the framer's response
  priority, atomics serialized per word behind earlier placement writes and
  ahead of the later packets of their QP on the same bytes, four replay records per QP in a REC part of a
  512-byte context line, duplicates answered from the records, and a hold
  timeout that puts a QP in error when its held requests never become
  due.
- SEND receive side (`gdr_recv_queue`): receive WQEs prefetched through
  the DMA, at most four per QP, into 64 shared entries found by SSN, SENDs
  placed from the offset they carry, receive completions with byte count
  and immediate in order behind their payload, and the receive queue
  flushed when the QP goes to error or a MODIFY takes it out of READY. A
  SEND whose receive WQE is still being read waits, with the later packets
  of its QP, in one of 8 packet lanes (`gdr_recv_park`) instead of being
  dropped, and a receive WQE completes in the step that moves ePSN past its
  message's end.
- Message-end records (`gdr_rsp_msgend`): 256 records, at most eight per
  QP, for WRITE with immediate and SEND ends that arrive ahead of ePSN; a
  message that ends at ePSN takes none.
- Receiver-not-ready wait at the requester: the QP waits `rnr_delay` ticks
  on the timer wheel and sends again from the refused PSN, and moves to
  error with status 7 after `rnr_retry_limit` RNR NAKs without progress.
- Failed context fill: the line is placed as zeros in RESET and marked
  failed, the operations waiting for it run on it and are counted, and
  CTX_ERR_QPN, CTX_ERR_STATUS and an optional MSI report it until MODIFY or
  DESTROY.
- Completion writer with 256 CQs, write fence, CQ doorbells and MSI vectors.
- Register file with the counter block, receive and transmit byte counters,
  RETX_FALLBACKS and the free counts of the five pools (FREE_RSP_BITMAPS,
  FREE_REQ_BITMAPS, FREE_MSG_ENDS, FREE_RECV_WQES, FREE_READ_RSPS); C header
  in `sw/gdr_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit; `rtl/gdr_engine.f` lists the design, `rtl/gdr_chk.f` the bound checkers |
| `dv/unit/` | Unit testbenches of the hardest units and the shared library |
| `dv/top/` | Two-engine testbench, one folder per test; `dv/model/` the C reference model |
| `dv/rumur/` | Murphi models of the retransmission protocol and the context pipeline |
| `dv/mutants/` | Mutant table and scripts |
| `dv/tests/cases/` | Test inputs written by the project |
| `doc/` | Specification, architecture, design review, protocol models, verification, synthesis |
| `syn/` | Elaboration and synthesis scripts |
| `sw/` | Register header |

## Running the checks

```
make lint test elab
```

`make test` runs every testbench under `dv/unit/` and `dv/top/` on a fixed
seed and ends with one line that counts the passed and failed tests. The
two-engine tests share one Verilator build of the bench, and each is chosen
with `+test=<name>`. `make test` gives them `+ci`, which selects each test's
CI form: the same checks and the same corner with fewer QPs, messages or
rounds. `make regress` runs every test in its full form, in `build/regress/`,
and prints the throughput and recovery figures at the end, with the
selective-recovery test at 16 messages a QP. The sample of at least 200
dropped frames that the recovery figure needs runs only under `make
recovery` and takes about 2.5 to 3 hours of simulation a seed. Tests listed in
`dv/known_issues.txt` run but do not fail either target, unless they fail to
build or run out of time. Every two-engine test has a cycle budget
(2,000,000 cycles with `+ci`, 60,000,000 without) and fails when it is
spent, so no test reaches the wall-clock limit. `make recovery` runs the
full selective-recovery test alone and prints its figures. While you work
on one test file, `python3 dv/scripts/run_tests.py --top-option
+define+TB_ONLY --top-option +define+TB_WITH_<FILE> <test>` builds a
two-engine model that leaves out the other optional test files
(`dv/top/common/tb_bench.sv` lists them). `make mutants-ci` runs the mutant rows of
the units listed in `dv/mutants/ci_units.txt`, all of which are killed by
unit benches. `make model` runs the rumur models and `make synth
SYN_TOP=<module>` synthesizes and times one module. Neither runs in CI, and
neither does `make regress`. `.ci/run` installs the packages the checks need,
runs lint, test, elab and the CI mutants, and prints a table with the time
of each target. A fresh-clone run of this version on 8 cores, alone on the
machine, took 1,099 s: make lint 37 s, make test 678 s (of it 484 s for the
two-engine build), make elab 20 s and make mutants-ci 361 s. That is within
the 45 minutes that CI aims at on 8 cores. The two-engine bench drives the
host-driver ports from one process per channel group, which cut its build
from about 1,660 s to 770 s on 3 jobs and made it simulate about six times
faster.
Verilator models are compiled at -O1 (`dv/scripts/run_tests.py`), which
compiled one of the two-engine model's largest C++ files in 64 s of CPU
against about ten minutes at the default -Os.

## Measured results

Each figure was measured by the make target named in its row, on this
version. Targets are the requirements' figures.

| Figure | Measured | Target | Measured by |
|---|---|---|---|
| Inline send latency, last doorbell beat to first transmit beat, context hit | 26 cycles in all eight samples, equal to the derived 26 | at most 48 | `make test` (`latency`) |
| Receive latency, last beat of an in-order WRITE to first beat of its ACK | 29 cycles in all eight samples, equal to the derived 29 | at most 32 | `make test` (`latency`) |
| Transmit throughput, 4 KB MTU, 256 QPs | 60.4 payload bytes a cycle over 16,000 cycles at the top level, 95.6% of the cycles payload beats; the scheduler's unit bench gives 63.1 over 40 QPs | at least 46.9 bytes a cycle | `make test` (`throughput`, `send_sched`) |
| Transmit throughput, 1 KB MTU, 256 QPs | 22.2 payload bytes a cycle over 16,000 cycles, limited by the 16 transmit records | none, a measurement | `make test` (`throughput`) |
| Pipeline B slots for clients other than the parser under an ACK flood | 108 of 328 contended slots (32.9%) | at least one in four | `make test` (`throughput`) |
| Selective recovery at 0.1% loss, 4 KB MTU, 16 QPs | not measured on this version. The sample of at least 200 dropped frames (250 messages of 256 KB a QP, about 256,000 data frames a run) needs about 46 million simulated cycles, about 2.5 to 3 hours a seed at the 4,800 to 5,300 cycles a second the two-engine model now runs at, and it was not run. The earlier 1 KB MTU form gave 1.143 and 98.57% on 7 dropped frames, too few to stand for the target | at most 1.5; at least 97% | `make recovery` (`sack_recovery` with `+recovery_sample`) |
| Retransmission protocol model | 741,569 states, no error, liveness holds | pass | `make model` |
| Context pipeline model | 630,077 states, no error, liveness holds | pass | `make model` |
| Setup slack at 1,875 ps, slow corner, whole engine before placement, ABC area mapping (RTL of this version's start, after the READ response table's pick tree) | −2,219.1 ps register to register (send scheduler ready set to the rate limiter's grant tiles), total −15,932,892.0 ps, 2,202,779 cells and 1,135 macros; ports within budget. The count of failing endpoints was not measured: the timing step was stopped by the kernel for want of memory while it listed them | no negative slack | `ABC_AREA=1 make synth` |
| Setup slack at 1,875 ps, slow corner, `gdr_rdat_table` alone after its pick tree | −127.8 ps register to register, −309.2 ps worst (a port path), 745 failing endpoints | no negative slack | `make synth SYN_TOP=gdr_rdat_table` |
| Setup slack at 1,875 ps, slow corner, `gdr_ctx_cache` alone before placement | −2,634.5 ps worst, −1,850.6 ps register to register, 4,815 failing endpoints (without the LRU rewrite) | no negative slack | `make synth SYN_TOP=gdr_ctx_cache` |
| Setup slack at 1,875 ps, slow corner, unit by unit before placement | `gdr_crc32_512` +350.5 ps; the other units negative, worst `gdr_rsp_seq` −1,250.3 ps on a port path (table in `doc/synthesis.rst`) | no negative slack | `make synth SYN_TOP=<unit>` |

The latency derivation is in `doc/architecture.rst`, section "Latency
derivation", and the bench checks both totals exactly.

## Tools

| Tool | Version |
|---|---|
| Verilator | 5.052 |
| slang | 11.0.0 |
| Yosys with read_slang | 0.69 |
| Verible | head of 2026-06-09 |
| rumur | 2025.02.02 (Debian package) |
| Python | 3.11, with Scapy from PyPI |
| zlib | 1.3.1 (Debian zlib1g-dev) |

## Known issues

Tests that fail stay in the suite and are listed in `dv/known_issues.txt`,
where `make test` reports them as known without failing. Each item below is
one issue and its reason. Results are from `make test` at seed 1 (CI
forms) on this version.

- READ and atomics: every READ and atomic test of the earlier rounds
  passes (`atomic_replay` and `read_error` stopped on a deadlock between
  pipeline B, the retransmission lookups, the request table and its range
  queue, which is fixed). `atomic_write` (DR-46) passes: placement holds a
  later packet while an earlier atomic of its QP may still write its bytes.
  That wait goes through the atomic engine, whose done events go through
  pipeline A, so six or more finished atomics queued ahead of the awaited
  one while placement's queues are full could close a loop; no test reaches
  it. While any READ or atomic request, release or flush waits at the
  responder table's input, or an atomic waits in its run queue, every
  later packet of every QP waits at placement, not only those of the
  atomic's QP, which costs placement throughput under READ traffic (found
  by reading, not measured). A DESTROY of a responder QP while its atomic is on AXI loses nothing
  (`atomic_evict`, DR-19 and DR-24, passes). A QP holds at most 8 READ and atomic entries ahead of ePSN (DR-25),
  but four QPs that stop together can still hold 31. A round's turn on an
  open READ or atomic looks it up without the SACK mark check, so a READ
  request the responder holds under a mark is sent again after a timeout,
  which no test checks (found by reading a trace). A MODIFY to ERROR that
  both pipelines see within a few cycles can be counted twice in
  QP_ERRORS (found by reading).
- `ready_set_pin` (DR-17): four QPs of one cache set streaming 4 KB WRITEs
  and a fifth QP of the set ringing its doorbell no longer stop engine 0.
  Every frame is sent without a retransmission and every completion is
  written by cycle 10,092, but the fifth QP's frame leaves 3,558 cycles
  after its doorbell and its WRITE lands 1,900 cycles before the streams
  end, where the test asks for 2,000.
- `recv_fill_fail` (DR-49) now passes. Its engine 1 had stopped sending
  while six busy QPs shared the set, as in `ready_set_pin`. The lane that
  DR-49 predicts to stay held after a failed refill is not reached by the
  test and is still open.
- SEND: every SEND test passes in its CI form. The full form of
  `send_msg_end` (40 QPs fill the message-end pool, `make regress`) fails:
  after the holes open, the completions of many QPs are not written within
  400,000 cycles; the cause is not found. A SEND ahead of ePSN whose receive WQE read
  has not been issued is still dropped, and so is a SEND that finds all 8
  packet lanes held. Waiting 4 KB packets keep their receive cells, so many
  of them can fill the receive buffer. A line written again by software
  while a lane holds its packets loses the lane and the cells. `msn` is not
  kept. A receive WQE read that fails puts the QP in error with status 6
  and is not fetched again.
- `write_imm_burst`: with host memory answering writes after 64 cycles, as
  the specification's bound assumes, 26 receive completion entries start
  their write more than 256 cycles after their packet's last beat (worst
  504).
- Selective acknowledgment: `sack_pools` now runs both bitmap pools out at
  the same time on both engines and passes (seeds 1 and 2). `sack_random`
  passes at seeds 1 and 6 and fails at seeds 2, 3, 4, 5, 7 and 8 on one to
  three resends of a PSN that an ACK had covered 1,000 to 2,500 cycles
  earlier. Both receive paths then run 1,500 to 5,500 cycles behind at 30
  to 45 bytes a cycle each way, so an ACK can wait behind requests held for
  the responder's pipeline, which Rule RX-1 exempts and the link's check
  does not model. Whether that receive backlog is itself a throughput fault
  is not found. A request held at pipeline A still holds the ACKs behind
  it, so the 64-cycle resend bound does not hold then (it is stated as an
  exception).
- `sack_recovery`: the lossless stall with three or more messages per QP
  reported earlier no longer shows at seed 1 (4 and 16 QPs of 3 messages
  run to the end, the 16-message form at link rate for its first 60,000
  cycles), and the cause of the earlier stall is not known. With 16 QPs of
  3 messages the lossless run sends 24,576 bytes again and the lossy run at
  0.1% takes 71 timeouts for 2 dropped frames (ratio 4.000), so timeouts
  fire while the paced link only queues. The short forms print the
  recovery figures without checking them against the targets, because
  about ten dropped frames cannot stand for them. The sample under `make
  recovery` checks them.
- The selective-recovery figure of this version is not measured on a
  sample of at least 200 dropped frames. `make recovery` needs about 46
  million simulated cycles a run, about 2.5 to 3 hours a seed at this
  version's simulation speed, and was not run.
- DESTROY: a DESTROY of a QP in READY now keeps its pool entries, as an
  eviction does, so the QP carries on with its SACK marks and sends no
  acknowledged packet again. `destroy_holes` then fails 3 checks: engine 1
  keeps 8 responder bitmaps, 16 message-end records and 24 receive WQE
  entries, because the MODIFY to RESET and the DESTROY that follow find
  the peer QPs not cached and return nothing before their lines are
  written again.
- Failed fills: a LOAD of a failed line now ends with
  QP_CMD_STATUS.ERROR, and CTX_ERR_QPN keeps the first failed QP (DR-36).
  `ctx_fill_set` fails 12 checks because the test arms its four failed
  fills back to back through one error range, so the first QP's fill never
  fails, and it does not yet expect the LOAD error. `ctx_fill_read`
  (DR-35): the specification now keeps the timer entry and the outstanding
  requests of a failed line, which the execute stage of pipeline B does
  not do yet, so the READ never completes after MODIFY.
- Design review: DR-33 (`recv_idle_qps`, idle QPs holding the whole
  receive WQE buffer), DR-34 (`rate_evict`, a paced QP lost on eviction)
  and DR-44 (`small_stream_loss`, a lossy stream of small messages not
  done within 200,000 cycles) fail as their findings predict. `rate_goback`
  (DR-47) passes, because its go-back of 64 packets did not show the
  wrap of `charge` that the finding predicts. DR-48 has no test (it needs
  50 million cycles).
- Timing: the whole engine misses the 533 MHz clock by a wide margin
  before placement (see Measured results and `doc/synthesis.rst`). The
  worst group of that run, the READ response table's release scan, is
  fixed (−127.8 ps register to register in its own run), but the whole
  engine has not been synthesized again, and no other failing path is
  fixed. `make pnr` does not exist.
- `gdr_send_sched` is 628 lines, all of them ports and the connections
  between its stages.
- Coverage, formal proofs and the remaining sign-off targets are not run
  yet.
