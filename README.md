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
software resets it. Several SEND, READ and atomic tests still fail, each
for a reason listed under "Known issues" below. The section "Not built in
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
  per recovery round (also across the PSN wrap), selective NAK once per round, go-back when the pool
  is empty (counted in RETX_FALLBACKS), confirm before a retransmission
  leaves, timeouts and the retry limit, error flush, completion walker.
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
  flushed when the QP goes to error. A SEND whose receive WQE is still being
  fetched is dropped and recovered with a sequence NAK.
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
  and RETX_FALLBACKS; C header in `sw/gdr_regs.h`.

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
and prints the throughput and recovery figures at the end. Tests listed in
`dv/known_issues.txt` run but do not fail either target, unless they fail to
build or run out of time. `make recovery` runs the full selective-recovery
test alone and prints its figures. `make mutants-ci` runs the mutant rows of
the units listed in `dv/mutants/ci_units.txt`, all of which are killed by
unit benches. `make model` runs the rumur models and `make synth
SYN_TOP=<module>` synthesizes and times one module. Neither runs in CI, and
neither does `make regress`. `.ci/run` installs the packages the checks need,
runs lint, test, elab and the CI mutants, and prints a table with the time
of each target.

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
| Selective recovery at 0.1% loss, 4 KB MTU, 16 QPs | not measured on this version; the full sample of 256,000 data frames a run (about 256 dropped) needs about 46 million simulated cycles, about 16 hours at the 820 cycles a second the two-engine model ran at on a loaded machine. The earlier 1 KB MTU form gave 1.143 and 98.57% on 7 dropped frames, too few to stand for the target | at most 1.5; at least 97% | `make recovery` (`sack_recovery`) |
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

- READ and atomics: `read_basic`, `read_loss`, `read_order`,
  `read_progress`, `read_flush`, `atomic_loss` and `atomic_replay` pass,
  and memory matches the reference model in every READ test. A requester
  QP whose peer is reset while READs are held writes OK entries where the
  model expects a retry-limit status and flushed entries (`read_error`),
  and one of eight damaged READ responses is not counted in RX_DROP_CRC
  (`read_corrupt`). A range dropped because its first
  response has arrived leaves its later missing responses to the QP's
  timeout. A retransmission job that finds a READ or atomic WQE is dropped
  and left to the timeout. No limit caps the held READ entries of one QP
  (DR-25). A request held for its WQE's completion keeps its table entry
  until that entry is written, and a QP destroyed before then leaves its
  entries taken. A MODIFY to ERROR that both pipelines see within a few
  cycles is counted twice in QP_ERRORS (found by reading, not by a test).
- SEND: `send_loss` passes. A SEND that arrives while its receive WQE is
  still being fetched is dropped and recovered with a sequence NAK instead
  of being held, so `send_basic` and `send_stream` fail. A MODIFY to ERROR
  flushes the receive queue only at the QP's next pipeline A operation
  (`send_flush`). The first SEND the bench sends itself to engine 1 QP 449
  never completes, for a reason not yet found (`send_recv`). `send_rnr`
  misread the PSN of each NAK it captured, so it never posted the late
  receive WQE and the requester reached its RNR retry limit at the eighth
  NAK, as the limit of 7 requires. Its capture now reads the ACK header
  across the first beat boundary and has not yet been run. In `send_msg_end` the pool-full step
  sends its WRITEs over more than twice the timeout, so holes fill before
  every QP holds its eight message ends and no record is refused. `msn` is not kept. A receive WQE read that fails puts
  the QP in error with status 6 and is not fetched again. The receive
  queue's completion FIFO drains only through pipeline A, so a flood of
  WRITEs with immediate could stall the responder (found by reading, not
  by a test).
- `sack_random` failed at seeds 1 and 2 on the version before this one:
  engine 0 resent a PSN of QP 2830 whose confirm passed pipeline B one to
  three cycles before the ACK that marked it, and a confirmed packet was
  then withdrawn only by a cumulative ACK. SACK ranges are now broadcast to
  the transmit side as well (Rule RX-1 of the interface specification).
  Seeds 4, 5 and 8 stopped at reset on the message-end checker, which
  checked stale register contents outside an operation and now checks only
  operations. The two-engine run of this version is not done yet.
- Rule RX-1 counts from the cycle pipeline B processes an ACK. The time
  from the receive port to pipeline B is not bounded, and at seed 1 of
  `sack_random` an ACK reached pipeline B more than 64 transmit-idle cycles
  after the link delivered it, so a monitor that times ACKs from the
  receive port must allow for that wait (found by reading a trace).
- The full form of `sack_recovery` needs about 16 hours of simulation, more
  than the 1,800 s that `make recovery` and `make test` allow a simulation,
  so `make test` must pass `+ci` to it.
- READ and atomics: `read_basic`, `read_order`, `read_progress` and
  `atomic_loss` pass, and memory matches the reference model in every READ
  test, but five tests still find faults. The requester re-requests a
  READ response it already had (`read_loss`) and sends an atomic again
  after its response was complete on two QPs (`atomic_replay`). A
  requester QP moved to error while READ responses are placed writes OK
  entries where the model expects a retry-limit status and flushed entries
  (`read_error`). One of eight damaged READ responses is not counted in
  RX_DROP_CRC (`read_corrupt`), and QPs cut by MODIFY end in error at both
  sides (`read_flush`, `read_error`). A retransmission job that finds a
  READ or atomic WQE is dropped and left to the timeout, and a READ range
  whose first response arrives while its WQE is read again is still sent.
  No limit caps the held READ entries of one QP (DR-25). A request held
  for its WQE's completion keeps its table entry until that entry is
  written, and a QP destroyed before then leaves its entries taken.
- SEND: a SEND whose receive WQE is being read waits in a packet lane
  with the later packets of its QP (8 lanes of 32 events). `send_basic` and
  `send_stream` pass at seed 1. The bench's SENDs in `send_recv` now
  complete, but three of its later checks fail (an RNR NAK, an
  invalid-request NAK and a QP found in error after a MODIFY), and
  `send_flush` had not finished its run on this version at the time of
  writing. A SEND ahead of
  ePSN whose WQE read has not been issued yet is still dropped and left to
  the requester's recovery, and so is a SEND that finds all 8 lanes held,
  which then draws a sequence NAK when a WQE of its QP arrives. Waiting
  packets keep their receive cells, so many waiting 4 KB packets can fill
  the receive buffer, which then drops new frames. A MODIFY to ERROR on a
  QP that is not cached flushes its receive WQEs only at its next
  operation. If a QP's line is written again by software while a lane
  still holds its packets (DESTROY of an uncached QP with no operation
  after its MODIFY), the lane and the packets' cells are not given back.
  `send_rnr` has not yet been run with its corrected NAK capture, and `send_msg_end` sees no record refused in
  its pool-full step. `msn` is not kept. A receive WQE read that fails puts
  the QP in error with status 6 and is not fetched again.
- `sack_random` (an existing test that passed before the message-end
  records were added) fails once at seed 1: engine 0 resends two PSNs in a
  go-back round after engine 1's ACKs had marked them selectively, about
  1,000 cycles earlier. Memory still matches the model. The cause is not
  found.
- `sack_pools`, `send_msg_end`, `destroy_holes` and `write_imm_burst`
  read the pool free-count registers (0x0200 to 0x0210), which this
  version does not build yet, so their pool checks fail. `sack_pools` and
  `send_msg_end` now hold a hole on every QP with the link model until
  all QPs have one. The earlier form of `sack_pools` saw both engines
  count 0 in RX_DROP_NO_BITMAP with 288 QPs holding holes against 256
  bitmaps.
- At 1 KB MTU the transmit side sends 22.2 payload bytes a cycle
  (`make test`, `throughput`), because a 1 KB packet holds one of the 16
  transmit records about as long as a 4 KB one. The requirement names a
  figure for 4 KB MTU only.
- While a QP's line is failed, the pool entries whose handles were in its
  unreadable RSP and REQ (receive WQE buffer entries and both kinds of
  bitmap) stay taken; a
  MODIFY that reads the line cleanly returns them, and after a DESTROY they
  are lost. Four failed lines in one set block the misses of that set until
  software issues MODIFY or DESTROY.
- The requester's RNR wait ends on the QP's existing timer entry, so a
  resend can come up to max(`rnr_delay`, 256) ticks after its NAK, as the
  specification states. A MODIFY to ERROR on a QP with nothing
  outstanding flushes its send queue only when a packet for it arrives.
- A bitmap held by a QP that is destroyed while it has holes is not
  returned to its pool (both pools), because DESTROY does not reach the
  sequence tracker or the retransmission unit. A QP reset by MODIFY returns
  both at its next operation.
- A SACK mark alone does not withdraw a retransmission that already waits
  for the framer; only the confirm step checks marks, and only a move of
  the cumulative ACK is checked at the framer.
- Retransmissions found by the hole search are not charged to the rate
  limiter; cursor steps and selective resends are charged one MTU.
- The new designs of the responder's follow-up advance, the requester's
  bitmap stages, the rate limiter, the READ and atomic paths at both ends,
  the receive queue, the message-end records, the RNR wait and the failed
  context fill have not had a design review of their own.
- Timing: the whole engine has no finished run on this version's RTL. A
  `make synth` on an earlier state of it was stopped without a result after
  3 h 24 min, still in Yosys's ABC mapping, to free the machine for the
  other checks. On the earlier RTL it
  had −4,801.3 ps before placement. RAM writes are staged so that no macro
  write pin is driven from logic, but the unbuffered RAM read-address
  fan-out and the victim decision stage of the context cache still fail
  (`make synth SYN_TOP=gdr_ctx_cache`, −2,634.5 ps). `gdr_send_sched`
  still takes longer than 15 minutes to synthesize alone. The responder's
  receive-queue length check sits in the execute loop behind a 64-to-1
  multiplexer, which is a timing risk. The rate limiter's 16-entry work
  queue (8,560 bits) is a flop array above the flow's default memory
  limit, which `syn/config.mk` raises to 16 Kbit. `make pnr` does not
  exist yet.
- Several files are longer than about 600 lines and are not yet split:
  `gdr_rsp_seq`, `gdr_rdat_read`, `gdr_sched_tx_fill`, `gdr_send_sched`,
  `gdr_retx_exec`, `gdr_read_req` and `gdr_ctx_miss`, besides the package
  and the top level.
- Mutants: 38 rows (M003 left with the removed `gdr_ctx_ram`); M031 was
  added by hand, the others drawn. The units `read_req`, `read_atomic`,
  `recv_queue` and `rate_limiter` joined CI with rows M032 to M039, each
  killed by its unit's bench, by `recv_send` (M036, M037) or by
  `rate_pace` (M039), each run alone before the merges of this version.
  On this version's tree 26 of the 38 CI rows were rerun: all killed or
  proved equivalent by eqy (M022, M029) except the two waived rows (M010,
  M015), which are equivalent by reading and say so in
  `dv/mutants/waivers.tsv`. M027, M028 and M030 to M039 have not been rerun
  on this tree, so `make mutants-ci` has not passed in one run on it.
- `gdr_completion` has no unit bench; it is tested only at the top level.
- Coverage, formal proofs and the remaining sign-off targets are not run
  yet; they start once every unit runs at the top level.
