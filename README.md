# Geldrop-RDMA

Geldrop-RDMA is a reliable-connection RDMA transport engine for one 200 Gb/s
Ethernet port, written in SystemVerilog for a single 533 MHz clock on ASAP7
with a 512-bit datapath. It serves 65,536 queue pairs through a 1,024-entry
context cache, carries its own transport over Ethernet II, 802.1Q, IPv4 or
IPv6 and UDP with a CRC-32 trailer, and places payload into host memory
cut-through. The specification is in `doc/interface.rst`, the
microarchitecture in `doc/architecture.rst`.

This version sends and receives RDMA WRITE (with and without immediate)
end to end between two engines, acknowledges selectively at both ends with
a pool of 256 bitmaps on each side, and limits the rate of each QP from the
CNPs it receives. The READ and atomic responder and the requester's
outstanding-request table are built and connected, but the sequence tracker
hands no request to the responder and the scheduler sends no READ or
atomic, so both are refused as before. SEND at the responder is not built.
The section "Not built in this version" of `doc/interface.rst` says what
the engine does when asked for what is missing.

## Block diagram

```
 rx_axis ──> gdr_rx_parser ──> rx cells ──> gdr_placement ──> DMA writes
                  │                              ^
                  v                              │ place / drop
           gdr_mem_protect ──> gdr_ctx_cache ────┤
            (key checks,       pipeline A: gdr_rsp_seq ──> gdr_ack_gen ─────────┐
             translation)        (bitmap pool, SACK)                            │
                               pipeline B: gdr_retx (bitmap pool), gdr_send_sched │
                                     │       │            │                     v
 doorbells ──> gdr_doorbell ─────────┘       │            └──> tx cells ──> gdr_tx_framer ──> tx_axis
                                             v                                  ^
                                  gdr_read_req, gdr_rate_limiter                │
                                  gdr_read_atomic (READ responses, atomics) ────┘

 gdr_timer_wheel, gdr_completion (CQs, MSI), gdr_regs (AXI4-Lite),
 gdr_dma (one AXI4 master for every host-memory access)
```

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
  request, and missing ranges asked again under the original PSN and tag.
- READ and atomic responder (`gdr_read_atomic`, handed its requests by the
  sequence tracker): 32 response entries with one kept for the request at
  ePSN, READs ahead of ePSN held until ePSN passes them, responses of one
  MTU at the framer's response priority, atomics serialized per word behind
  earlier placement writes, four replay records per QP in a REC part of a
  512-byte context line, duplicates answered from the records, and a hold
  timeout that puts a QP in error when its held requests never become
  due.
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
with `+test=<name>`. Tests listed in `dv/known_issues.txt` run but do not
fail the target, unless they fail to build or run out of time. `make
recovery` runs the selective-recovery test alone and prints its figures. `make
mutants-ci` runs the mutant rows of the units listed in
`dv/mutants/ci_units.txt`. `make model` runs the rumur models and `make
synth SYN_TOP=<module>` synthesizes and times one module; neither runs in
CI. `.ci/run` installs the packages the checks need and runs lint, test,
elab and the CI mutants.

## Measured results

Each figure was measured by the make target named in its row, on this
version. Targets are the requirements' figures.

| Figure | Measured | Target | Measured by |
|---|---|---|---|
| Inline send latency, last doorbell beat to first transmit beat, context hit | 26 cycles in all eight samples, equal to the derived 26 | at most 48 | `make test` (`latency`) |
| Receive latency, last beat of an in-order WRITE to first beat of its ACK | 29 cycles in all eight samples, equal to the derived 29 | at most 32 | `make test` (`latency`) |
| Transmit throughput, 4 KB MTU, 256 QPs | 39.4 payload bytes a cycle over 16,000 cycles at the top level (a listed miss: 142 of the 512 WRITEs are never sent); the scheduler's unit bench gives 63.1 over 40 QPs | at least 46.9 bytes a cycle | `make test` (`throughput`, `send_sched`) |
| Selective recovery at 0.1% loss, 16 QPs | retransmitted over dropped payload bytes 1.000 (4 frames of 1 KB dropped); goodput 99.07% of the lossless run (331,220 against 328,128 cycles) | at most 1.5; at least 97% | `make recovery` (`sack_recovery`) |
| Retransmission protocol model | 741,569 states, no error, liveness holds | pass | `make model` |
| Context pipeline model | 630,077 states, no error, liveness holds | pass | `make model` |
| Setup slack at 1,875 ps, slow corner, whole engine before placement (earlier RTL, without the bitmap pools, rate limiter, READ units and this version's RAM write staging; the run on this version's RTL was stopped by the kernel for lack of memory) | −4,801.3 ps register to register, 43,812 failing endpoints; ports within budget | no negative slack | `make synth` |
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

- READ and atomics run end to end and memory matches the reference model
  byte for byte, but every READ and atomic completion entry carries opcode
  0xFF where the specification asks for the WQE opcode, because the
  completion run does not record it. Every READ and atomic test that
  reaches such a completion fails on this, and `read_loss` and
  `read_basic` on nothing else. The tests also
  found four faults: the requester sends an atomic again after its response
  was complete (`atomic_replay`), a lost READ response behind later WRITEs
  that close the window is never recovered (`read_order`), a READ and an
  atomic whose ACKs are lost while their responses arrive never complete,
  and an atomic duplicated while held behind a lost READ request ends in
  error statuses (`atomic_loss`), and a requester QP moved to error while
  READ responses are placed leaves one completion unwritten
  (`read_error`). Held READ entries are freed at the QP's next packet after
  a MODIFY to RESET or ERROR, not at once (DR-22), no limit caps the entries
  one QP may hold (DR-25), and a READ that no response answers does not
  count as progress for the timer (DR-27).
- Not built: the SEND receive side (receive WQE fetch and message-end
  records), and SEND at the requester, which moves its QP to error with
  status 2. The SEND tests (`send_basic`, `send_loss`, `send_stream`,
  `send_rnr`, `send_msg_end`, `send_flush`, `send_recv`) fail for this
  reason. Without message-end records, an out-of-order end of a WRITE with
  immediate is refused with a selective NAK.
- `sack_pools` expects RX_DROP_NO_BITMAP of at least 32 with 288 QPs
  holding holes against 256 bitmaps, but 36 of its QPs end with a WRITE
  with immediate, which is refused ahead of ePSN without borrowing a bitmap
  until message-end records exist, so only 252 QPs borrow and the counter
  stays 0. Every message still lands once and completes in order.
- `throughput`: 39.4 payload bytes a cycle against 46.9. Engine 0 sends
  370 of the 512 WRITEs and nothing after cycle 51,405, with no timeout or
  retransmission: 70 QPs, in runs of about seven QP numbers every fifteen,
  send nothing, so the send scheduler loses their doorbells or turns. The
  cause is not found and no fix has been tried. The same test measured
  20.9% of contended pipeline B slots for clients other than the parser
  under an ACK flood, where one slot in four is reserved (design review
  DR-09).
- `write_protection`: a QP moved to error by a bad-rkey WRITE writes no
  flushed completion for its posted receive WQEs or for a send WQE posted
  afterwards, because the receive queue and the later send WQEs are not
  flushed yet.
- A context fill that ends with a DMA error discards the timer expiries and
  doorbells waiting for that QP, so the QP can keep packets outstanding
  without a timeout. Software must reset the engine after a context DMA
  error.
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
  bitmap stages, the rate limiter and the READ and atomic paths at both
  ends have not had a design review of their own.
- Timing: the whole engine has no run on this version's RTL, because the
  kernel stopped Yosys for lack of memory after 1 h 36 min while other
  builds ran. On the earlier RTL it had −4,801.3 ps before placement. RAM
  writes are now staged so that no macro write pin is driven from logic,
  but the unbuffered RAM read-address fan-out and the victim decision stage
  of the context cache still fail (`make synth SYN_TOP=gdr_ctx_cache`,
  −2,634.5 ps). `gdr_send_sched` still takes longer than 15 minutes to
  synthesize alone. The rate limiter's 16-entry work queue (8,560 bits) is
  a flop array above the flow's default memory limit, which `syn/config.mk`
  raises to 16 Kbit. `make pnr` does not exist yet.
- Several files are longer than about 600 lines and are not yet split:
  `gdr_rsp_seq`, `gdr_rdat_read`, `gdr_sched_tx_fill`, `gdr_send_sched`,
  `gdr_retx_exec`, `gdr_read_req` and `gdr_ctx_miss`, besides the package
  and the top level.
- Mutants: 29 of the 30 drawn rows remain, since M003 left with the line
  of the removed `gdr_ctx_ram`, and M031, a reversed compare of the atomic
  window, was added to the table by hand rather than drawn (killed by
  `send_sched`). Every row of the CI units is killed by its test or proved
  equivalent by eqy (M022 in `gdr_retx`, M029 in `gdr_tx_framer`), except
  the two waived rows (M010, M015), which are equivalent by reading and say
  so in `dv/mutants/waivers.tsv`. The new units of this version have no
  drawn rows.
- `gdr_completion` has no unit bench; it is tested only at the top level.
- Coverage, formal proofs and the remaining sign-off targets are not run
  yet; they start once every unit runs at the top level.
