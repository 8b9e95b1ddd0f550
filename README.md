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
READ, SEND, selective-acknowledgment and rate-limiter tests still fail, and
the new tests of the latest design review mostly have not run yet, each for
a reason listed under "Known issues" below. The section "Not built in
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
  ePSN, READs ahead of ePSN held until ePSN passes them, responses of one
  MTU at the framer's response priority, atomics serialized per word behind
  earlier placement writes, four replay records per QP in a REC part of a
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
recovery` and takes about 16 hours of simulation. Tests listed in
`dv/known_issues.txt` run but do not fail either target, unless they fail to
build or run out of time. Every two-engine test has a cycle budget
(2,000,000 cycles with `+ci`, 60,000,000 without) and fails when it is
spent, so no test reaches the wall-clock limit. `make recovery` runs the
full selective-recovery test alone and prints its figures. `make mutants-ci` runs the mutant rows of
the units listed in `dv/mutants/ci_units.txt`, all of which are killed by
unit benches. `make model` runs the rumur models and `make synth
SYN_TOP=<module>` synthesizes and times one module. Neither runs in CI, and
neither does `make regress`. `.ci/run` installs the packages the checks need,
runs lint, test, elab and the CI mutants, and prints a table with the time
of each target. A fresh-clone run of this version on 8 cores, beside
simulations of lower priority, took 3,369 s: make lint 72 s, make
test 2,510 s, make elab 49 s and make mutants-ci 729 s. Of make
test, 1,477 s is the two-engine build (895 s of it Verilator's
single-threaded front end) and 831 s the throughput test, the longest
simulation. This is over the 45 minutes that CI aims at on 8 cores.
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
| Selective recovery at 0.1% loss, 4 KB MTU, 16 QPs | not measured on this version. The sample of at least 200 dropped frames (250 messages of 256 KB a QP, about 256,000 data frames a run) needs about 46 million simulated cycles, about 16 hours at the 800 cycles a second the two-engine model ran at here, so it was not run. The earlier 1 KB MTU form gave 1.143 and 98.57% on 7 dropped frames, too few to stand for the target | at most 1.5; at least 97% | `make recovery` (`sack_recovery` with `+recovery_sample`) |
| Retransmission protocol model | 741,569 states, no error, liveness holds | pass | `make model` |
| Context pipeline model | 630,077 states, no error, liveness holds | pass | `make model` |
| Setup slack at 1,875 ps, slow corner, whole engine before placement, ABC area mapping (RTL of this version's start, before its ready-set split and READ, responder, cache and retransmission changes) | −6,645.7 ps register to register, 38,901 failing endpoints, 2,103,735 cells and 1,135 macros; ports within budget | no negative slack | `ABC_AREA=1 make synth` |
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

- READ and atomics: `atomic_replay` still sees engine 0 send an atomic
  again after its response was complete on three QPs of its idle-QP step;
  memory shows no double execution, and the cause is not found.
  `read_error` now drops every copy of its first READ by PSN, and the
  completions of its responder-reset step are then not all written within
  400,000 cycles; whether the requester or the test is wrong is not found.
  `atomic_write` (DR-46) shows 7 of 8 unfenced WRITEs that follow a
  fetch-and-add of the same word overwritten by the atomic's later write.
  No limit caps the held READ entries of one QP (DR-25). A request held for
  its WQE's completion keeps its table entry until that entry is written.
  A MODIFY to ERROR that both pipelines see within a few cycles can be
  counted twice in QP_ERRORS (found by reading).
- SEND: every SEND test passes. A SEND ahead of ePSN whose receive WQE read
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
- Selective acknowledgment: `sack_pools` now holds its holes through
  recovery without reaching the retry limit, but only 174 of its 264 QPs
  borrow a bitmap, so neither pool runs out and RX_DROP_NO_BITMAP stays 0.
  The pool-empty fallbacks are checked only in the `rsp_seq` and `retx`
  unit benches. A request held at pipeline A still holds the ACKs behind
  it, so the 64-cycle resend bound of the specification does not hold then
  (it is stated as an exception).
- `sack_recovery` stalls with three or more messages of 256 KB per QP on
  the paced link at 4 KB MTU: both engines stop sending after about 10,100
  cycles of the lossless run, and the test ends on its own stall check and
  cycle budget. The same traffic with one message per QP completes, so the
  short form that `make test` runs (4 QPs of one message at 2% loss) does
  not show it, while `make regress` and `make recovery` do. The cause is not
  found. That short form itself misses the goodput target (0.9473 of the
  lossless run against 0.97, 9 frames dropped), because two of its losses
  were recovered by timeouts, which a run of 26,000 cycles cannot absorb.
- The selective-recovery figure of this version is not measured on a
  sample of at least 200 dropped frames. `make recovery` needs about 46
  million simulated cycles a run, many hours at the speed of the
  two-engine model. `make regress` runs a 16-message form and `make test`
  a short form at 2% loss.
- DESTROY and MODIFY to RESET now return a QP's bitmaps, message-end
  records, receive WQE entries and held READ entries to their pools, and
  `destroy_holes` reads every pool full again. A DESTROY of a QP that is
  still READY with holes open also returns the requester's bitmap, so the
  QP, still READY in host memory, goes back from its hole and resends PSNs
  that the peer had acknowledged selectively (24 checks of `destroy_holes`).
  The specification does not yet say whether a DESTROY in READY may lose the
  SACK marks. Events that arrive after a DESTROY refill the line.
- Design review: DR-31 (`qp_reuse`) is fixed and passes. DR-33
  (`recv_idle_qps`, idle QPs holding the whole receive WQE buffer), DR-34
  (`rate_evict`, a paced QP lost on eviction), DR-35 (`ctx_fill_read`, the
  READ of a failed line never completes after MODIFY), DR-36
  (`ctx_fill_set`, four failed fills in one set, fixed only for packets that
  miss in such a set) and DR-44 (`small_stream_loss`, a lossy stream of
  small messages not done within 200,000 cycles) fail as their findings
  predict. DR-45 to DR-51 come from a review of the READ, atomic, receive
  and rate-limiter parts. DR-47 to DR-51 have no test yet.
- Timing: the whole engine misses the 533 MHz clock by a wide margin
  before placement (see Measured results and `doc/synthesis.rst`). That run
  used ABC's area script, because the speed script did not finish in two
  earlier attempts, and it ran on the RTL at the start of this version's
  work, before the send scheduler's ready set was split into slot groups.
  No failing path of that run has been fixed. `make pnr` does not exist.
- `gdr_send_sched` is 628 lines, all of them ports and the connections
  between its stages.
- Coverage, formal proofs and the remaining sign-off targets are not run
  yet.
