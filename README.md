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
design-review and latency tests still fail, and the frames of the
selective-recovery sample were not checked, each for a reason listed under "Known issues" below. The section "Not built in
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
recovery` (`dv/scripts/recovery.py`), which runs the lossless and lossy runs
of each seed as separate processes side by side, about 23 million cycles
each. Tests listed in `dv/known_issues.txt` run but do not fail either
target, unless they fail to build or run out of time. Every two-engine test
has a cycle budget (2,000,000 cycles with `+ci`; in its full form the
`budget` file of its folder, three times its length at seed 1 plus its
longest wait) and fails when it is spent, so no test reaches the wall-clock
limit. While you work
on one test file, `python3 dv/scripts/run_tests.py --top-option
+define+TB_ONLY --top-option +define+TB_WITH_<FILE> <test>` builds a
two-engine model that leaves out the other optional test files
(`dv/top/common/tb_bench.sv` lists them). `make mutants-ci` runs the mutant rows of
the units listed in `dv/mutants/ci_units.txt`, all of which are killed by
unit benches. `make model` runs the rumur models and `make synth
SYN_TOP=<module>` synthesizes and times one module. Neither runs in CI, and
neither does `make regress`. `.ci/run` installs the packages the checks need,
runs lint, test, elab and the CI mutants, and prints a table with the time
of each target. A fresh-clone run of this version on 8 cores, beside one other simulator
build, passed in 1,722 s: make lint 52 s, make test 883 s (of it 735 s for
the two-engine build), make elab 22 s and make mutants-ci 759 s (47 rows
killed, 2 proved equivalent, 2 survived as waived). `make regress
TOP_BUILD_JOBS=4` on this version passed: every unit bench and every
two-engine test in its full form passed (67 in all) apart from the 4
listed known issues, which failed as listed, in about 50 minutes beside the CI run, the longest being the
regression form of `sack_recovery` (763 s). The two-engine bench drives the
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
| Transmit throughput, 1 KB MTU, 256 QPs | 20.0 payload bytes a cycle over 16,000 cycles, limited by the 16 transmit records | none, a measurement | `make test` (`throughput`) |
| Pipeline B slots for clients other than the parser under an ACK flood | 18 of 21 contended slots (85.7%); the parser's events now issue on the retransmission unit's ready alone, so far fewer slots are contended | at least one in four | `make test` (`throughput`) |
| Selective recovery at 0.1% loss, 4 KB MTU, 16 QPs, 1,048,576,000 payload bytes from engine 0 | retransmitted over dropped bytes 1.004, 1.000 and 1.004, goodput 99.91%, 99.90% and 99.90% of the lossless run, on 235, 261 and 252 dropped data frames at seeds 1, 2 and 3. `make recovery` itself ended in failure: the frame check of each run (`check_frames.py`) could not start, because scapy was not installed on the machine that ran it, so the frames of these runs were not checked | at most 1.5; at least 97% | `make recovery SEEDS="1 2 3"` |
| Retransmission protocol model | 741,569 states, no error, liveness holds | pass | `make model` |
| Context pipeline model | 630,077 states, no error, liveness holds | pass | `make model` |
| Setup slack at 1,875 ps, slow corner, whole engine before placement, ABC area mapping (RTL of this version's start) | −2,413.5 ps register to register (pipeline B's write-back through the ready set to the rate limiter's grant tiles), total −17,324,264.3 ps, 33,978 failing endpoints, 2,232,875 cells and 1,145 macros; ports within budget; failing endpoints by unit in `doc/synthesis.rst` | no negative slack | `ABC_AREA=1 make synth` |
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
forms) on this version unless a line says otherwise.

- Receive port under traffic both ways: pipeline B issued the parser's
  ACKs only while the send scheduler was ready as well, and a scheduler
  transmitting at line rate is seldom ready, so the ACKs and the data
  events queued behind them held the receive port back about 30% of the
  time (about 33 bytes a cycle each way, found with the `+rx_probe` monitor
  of the two-engine bench). Parser events now issue on the retransmission
  unit's ready alone. On this version 16 QPs of 3 messages of 256 KB each
  way (`sack_recovery +recovery_sample +recovery_messages=3
  +recovery_run=lossless +recovery_ways=2 +rx_probe`, seed 1) finish in
  282,102 cycles with no receive cycle held back, no timeout and nothing
  sent again. No lossy run both ways was made.
- Requester stops: with the retransmission unit's job queue at its soft
  limit and four unconfirmed jobs in the scheduler, pipeline B held the
  confirms those jobs wait for, so the requester stopped (the full form of
  `send_msg_end`). Client operations now issue on the unit's client ready,
  which leaves out its job and search queues; `send_msg_end` then passes
  in its full form at seed 1 (`make regress`). A second loop is
  not fixed: with 16 QPs of 3 messages and a timeout of 64 ticks
  (`sack_recovery` with `+recovery_messages=3 +recovery_run=lossless
  +recovery_timeout_ticks=64`), engine 0 holds the scheduler's ready low
  from cycle 11,165 with its new-job queue at almost full, so no confirm,
  turn or timer expiry issues and the traffic never completes. It is found
  by a probe and not yet in a listed test; the CI and regression forms use
  256 ticks.
- `small_stream_loss` (DR-44): one advance now passes every held WRITE
  with immediate of its run, and a message end at the true ePSN takes no
  record (two `tb_rsp_seq` cases). The test still fails 11 checks: the
  requester resends the lost message 1,170 cycles after it, the QP's eight
  records fill and later message ends are refused as specified, and the
  lossless stream itself takes 54,305 cycles because the requester sends
  bursts of 8 to 10 messages about 420 cycles apart. A SEND end still
  stops an advance, because the receive queue completes one receive WQE
  per advance.
- READ and atomics: every READ and atomic test passes. A recovery round
  and a selective NAK no longer send again, or look up, a READ or atomic
  request whose PSN a SACK range marked (`retx_timeout_skips_marked_read`).
  Left: a mark set after that check does not stop a re-request already on
  its way, because re-requests have no confirm; a timeout looks up only
  the oldest incomplete READ below the acknowledged PSN, where the
  specification asks for each; the link does not fail a READ request sent
  while a marked range covers it. Placement holds a later packet while an
  earlier atomic of its QP may still write its bytes (DR-46). That wait
  goes through the atomic engine, whose done events go through pipeline A,
  so six or more finished atomics queued ahead of the awaited one while
  placement's queues are full could close a loop; no test reaches it.
  While any READ or atomic request, release or flush waits at the
  responder table's input, or an atomic waits in its run queue, every
  later packet of every QP waits at placement (found by reading, not
  measured). A QP holds at most 8 READ and atomic entries ahead of ePSN
  (DR-25), but four QPs that stop together can still hold 31. A MODIFY to
  ERROR that both pipelines see within a few cycles can be counted twice
  in QP_ERRORS (found by reading).
- `ready_set_pin` (DR-17): the livelock is fixed (a QP named for eviction
  keeps its turns until it starts a packet, and the victim asks once per
  release). Every frame is sent without a retransmission, but the fifth
  QP's frame leaves 3,558 cycles after its doorbell and its WRITE lands
  1,900 cycles before the streams end, where the test asks for 2,000.
  `recv_fill_fail`, stopped by the same livelock, passes.
- DR-49: a lane whose QP's line failed to fill is now drained and freed
  (`recv_send` case). A MODIFY that reads the line back without RSP written
  again waits for good for the receive WQE that was in flight, so software
  must write the whole line before MODIFY (specification, Known issues).
- SEND: a SEND ahead of ePSN whose receive WQE read has not been issued is
  still dropped, and so is a SEND that finds all 8 packet lanes held.
  Waiting 4 KB packets keep their receive cells, so many of them can fill
  the receive buffer. `msn` is not kept. A receive WQE read that fails puts
  the QP in error with status 6 and is not fetched again.
- `write_imm_burst`: with host memory answering writes after 64 cycles, as
  the specification's bound assumes, 26 receive completion entries start
  their write more than 256 cycles after their packet's last beat (worst
  504; 107 of 256 in the full form, worst 505). The test measures the
  bound as the specification states it. The completion order queue adds
  two cycles to every responder completion.
- Selective acknowledgment: `sack_random` passes at seeds 1 to 8 with both
  links paced at 200 Gb/s (its CI form) and unpaced, and `sack_pools`
  passes. The link's resend check follows Rule RX-1 and exempts a resend,
  printed and counted, only when the requester's receive port was held
  back after the covering ACK (0 to 3 a seed). A request held at pipeline A
  still holds the ACKs behind it, so the 64-cycle resend bound does not
  hold then (stated as an exception). A packet's timeout counts from its
  PSN, and with 16 QPs starting 4 KB streams a packet can wait about 5,000
  cycles before the port, so `sack_recovery` uses 256 ticks of 64 cycles.
- `sack_recovery`: the regression form (`make regress`, 16 QPs of 16
  messages one way at 0.1% loss) passes: 18 dropped frames, retransmitted
  over dropped bytes 1.000 and goodput 0.9989 of the lossless run, too few
  frames to stand for the target. The sample on at least 200 dropped frames
  (`make recovery`) meets both targets, but its frame check did not run
  (Measured results).
- `recv_idle_qps` (DR-33): 16 idle QPs holding the whole receive WQE buffer
  starve the SEND stream of a 17th QP, which reaches its retry limit.
- `rate_evict` (DR-34) and `ctx_fill_read` (DR-35) now pass. The failed
  line of `ctx_fill_read` keeps its timer entry and its requests, because
  the context cache now tells pipeline B's execute stage that its line
  failed. DR-35's held atomic records are not built. `destroy_holes` passes
  in both forms: MODIFY to RESET and DESTROY of a QP that is not cached
  load its line first and return its pool entries. If every way of the
  QP's set holds a failed line, the command ends at once with nothing
  returned (specification, Known issues). `ctx_fill_set` passes.
- DR-48 has no test (it needs 50 million cycles).
- Timing: the whole engine misses the 533 MHz clock before placement, at
  −2,413.5 ps register to register with 33,978 failing endpoints on the
  RTL of the run in Measured results (`doc/synthesis.rst`). No failing path
  was fixed, and the RTL changed since. `make pnr` does not exist.
- `gdr_send_sched` is 628 lines, all of them ports and the connections
  between its stages.
- Coverage, formal proofs and the remaining sign-off targets are not run
  yet.
