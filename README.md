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
build or run out of time. `make recovery` runs the full selective-recovery
test alone and prints its figures. `make mutants-ci` runs the mutant rows of
the units listed in `dv/mutants/ci_units.txt`, all of which are killed by
unit benches. `make model` runs the rumur models and `make synth
SYN_TOP=<module>` synthesizes and times one module. Neither runs in CI, and
neither does `make regress`. `.ci/run` installs the packages the checks need,
runs lint, test, elab and the CI mutants, and prints a table with the time
of each target. How long `.ci/run` takes is not yet measured on an
otherwise idle machine. On a shared 8-core machine, make lint took 70 s and
the two-engine build of make test 1,689 s; the whole run was not timed to
its end. Verilator models are compiled at -O1 (`dv/scripts/run_tests.py`),
which compiled one of the two-engine model's largest C++ files in 64 s of
CPU against about ten minutes at the default -Os.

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
| Setup slack at 1,875 ps, slow corner, whole engine before placement (earlier RTL, without the bitmap pools, rate limiter, READ units and this version's RAM write staging; a run on an earlier state of this version's RTL, before its last merges, was stopped without a result after 3 h 24 min, still in Yosys's ABC mapping) | −4,801.3 ps register to register, 43,812 failing endpoints; ports within budget | no negative slack | `make synth` |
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
one issue and its reason.

- READ and atomics: `read_loss` and `read_flush` now pass. `atomic_replay`
  passed on a build of the READ changes alone, but on the integrated
  version engine 0 again sends an atomic after its response was complete
  on three QPs of its idle-QP step, so an interaction with another change
  of this version is still to be found. `read_error` still finds OK entries where the model expects a retry-limit
  status and flushed entries after a responder reset with READs held, and
  `read_corrupt` counts 7 of 8 damaged READ responses in RX_DROP_CRC. No
  limit caps the held READ entries of one QP (DR-25). A request held for
  its WQE's completion keeps its table entry until that entry is written,
  and a QP destroyed before then leaves the entry taken. A READ range that
  is dropped because its first response has arrived is dropped whole, so
  any later response of it that is missing waits for the QP's timeout. A
  MODIFY to ERROR that both pipelines see within a few cycles can be
  counted twice in QP_ERRORS (found by reading).
- SEND: `send_basic`, `send_stream` and `send_loss` pass. `send_flush` sees
  two unexpected responder entries with status 1 and a SEND to a QP in
  error whose completions are not all written, and `send_recv` misses its
  RNR NAK and invalid-request NAK checks. `send_rnr`'s frame capture read
  the NAK PSN from the wrong bytes and was corrected. With the correction
  the RNR wait and the retry limit behave as specified, and the test now
  fails on the bytes of a WRITE with immediate that the responder placed
  behind the refused SEND before the model owned them. A SEND ahead of ePSN whose receive WQE read has not been
  issued is still dropped, and so is a SEND that finds all 8 packet lanes
  held. Waiting 4 KB packets keep their receive cells, so many of them can
  fill the receive buffer. A MODIFY to ERROR of a QP that is not cached
  flushes its receive WQEs only at its next operation, and a line written
  again by software while a lane holds its packets loses the lane and the
  cells. `msn` is not kept. A receive WQE read that fails puts the QP in
  error with status 6 and is not fetched again.
- `write_imm_burst` finds 23 of 64 receive completions (its CI form) written more than
  1,000 cycles after their packet (worst 1,260). The specification bounds
  this at 256 cycles only with host memory answering writes within 64
  cycles, and the bench's memory answers in 400, so the test's 1,000 is an
  assumed figure.
- Selective acknowledgment: `sack_random` still sees engine 0 send PSNs
  that were acknowledged, cumulatively and selectively, on this version,
  which broadcasts SACK ranges to the transmit side (Rule RX-1 of the
  interface specification). RX-1 counts its 16 idle cycles from the cycle
  pipeline B processes the ACK, the time from the receive port to pipeline B
  has no bound, and the bench's monitor allows 64 transmit-idle cycles from
  the ACK's delivery, so the failure is not yet split between the RTL and
  that gap. `sack_pools` now holds a hole on every QP with the link model
  until all QPs have one, and in its CI form engine 1's requester QPs end
  their first WRITE with status 4 (retry limit exceeded) and the second
  FLUSHED while the holes are held, so the test stops before its pool
  checks. Whether the hold outlasts the retry budget the test set or the RTL
  retries too early is not yet found.
- `rate_cnp` fails on this version because of a race in the test, found
  by comparing frame captures of builds with and without the change to 16
  translations in flight: the test keeps CE marking on until it reads
  CNP_RX, about 430 cycles after the CNP, which is longer than the 4-tick
  CNP interval it sets, so with the earlier transmit timing a second
  request is marked, a second CNP cuts the rate again as the specification
  requires, and the test's expected rate assumes one cut. The test is to
  stop marking after the first marked frame and check one CNP; that change
  is not made yet.
- Throughput at 1 KB MTU is 22.2 payload bytes a cycle (`make test`,
  `throughput`), because a 1 KB packet holds one of the 16 transmit records
  about as long as a 4 KB one. The requirement gives a figure for 4 KB MTU
  only. In one throughput run engine 0 resent one frame on a lossless link,
  with no failed check and memory equal to the model; the cause was not
  looked for.
- The selective-recovery figure of this version is not measured: the
  sample of at least 200 dropped frames needs about 16 hours of
  simulation (`make recovery`). `make regress` runs a 16-message form and
  `make test` a 5-message form of the same test, whose figures rest on a
  few dropped frames only.
- A DESTROY or a MODIFY to RESET does not return a QP's bitmaps (both
  pools), message-end records, receive WQE entries or held READ entries to
  their pools, because the command reaches neither the sequence tracker nor
  the retransmission unit (`destroy_holes` fails, and also sees flushed
  requester entries that differ from the model after a MODIFY to ERROR
  with holes open). While a QP's line is failed, the entries whose handles
  were in its unreadable RSP and REQ stay taken until a clean MODIFY. Four
  failed lines in one set block the misses of that set until software
  issues MODIFY or DESTROY.
- The requester's RNR wait ends on the QP's existing timer entry, so a
  resend can come up to max(`rnr_delay`, 256) ticks after its NAK, as the
  specification states, and the go-back at its end starts at `rnr_psn`
  (DR-41). A MODIFY to ERROR on a QP with nothing outstanding flushes its
  send queue only when a packet for it arrives.
- Design review DR-31 to DR-44 (responder follow-up advance, READ and
  atomic paths, receive queue, message-end records, rate limiter, RNR wait
  and failed context fill) found eight high-severity faults, all still
  open: among them a MODIFY that rereads only CFG of a cached line (DR-31),
  a receive flush that can complete a WQE twice (DR-32), idle QPs holding
  the whole receive WQE buffer (DR-33), a paced QP lost on eviction
  (DR-34), a READ completed OK with data missing after a failed fill and
  MODIFY (DR-35), and a set blocked by four failed fills (DR-36). Two-engine
  tests written from the specification for DR-31 to DR-36 and DR-44 first
  ran in the `.ci/run` of this version: `qp_reuse` (DR-31), `rate_evict`
  (DR-34), `ctx_fill_read` (DR-35) and `ctx_fill_set` (DR-36) fail as
  their findings predict, and `recv_flush_race` (DR-32) passes its receive
  checks and fails only the end-of-test window probe, which finds no QP in
  READY. `recv_idle_qps` (DR-33) fails as predicted, and
  `small_stream_loss` (DR-44) does not finish the lossy stream of small
  messages within its wait.
- Timing: the whole engine has no timing figure on this version's RTL.
  A `make synth` with the hierarchy kept, started at the beginning of this
  version's work, mapped 190 modules and was stopped without a netlist
  after 3 h 15 min, still in ABC on the send scheduler's ready set
  (`doc/synthesis.rst`, "Whole engine"). The ready set has been split into
  32 slot groups since, and `make synth SYN_TOP=gdr_sched_ready` now
  finishes in about 8 minutes, but the whole engine has not been run again.
  The figures in the table above come from earlier RTL. `make pnr` does
  not exist yet.
- The context cache's packet drops still reach placement through
  `gdr_retx`, the rate limiter's work queue and the SACK search's work
  queue are still flop arrays that need `SYNTH_MEMORY_MAX_BITS = 16384` in
  `syn/config.mk`, and `gdr_rsp_seq`, `gdr_retx_exec`, `gdr_read_req`,
  `gdr_rdat_read` and `gdr_ctx_miss` are longer than about 600 lines and
  not yet split. `gdr_send_sched` is 628 lines, all of them ports and the
  connections between its stages.
- The end-of-test checks of every two-engine test now send two WRITEs
  beyond the window of one QP in READY on each engine and require both to
  be dropped unanswered. A test that leaves no QP in READY fails that probe
  (`write_protection`, which fails only there, and `recv_flush_race` and
  `send_recv`); the probe is to bring up a QP of its own instead.
- `gdr_completion` has no unit bench; it is tested only at the top level.
- Coverage, formal proofs and the remaining sign-off targets are not run
  yet; they start once every unit runs at the top level.
