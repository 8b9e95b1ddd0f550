# Geldrop-RDMA

Geldrop-RDMA is a reliable-connection RDMA transport engine for one 200 Gb/s
Ethernet port, written in SystemVerilog for a single 533 MHz clock on ASAP7
with a 512-bit datapath. It handles 65,536 queue pairs through a 1,024-entry
context cache, supports SEND, RDMA WRITE with and without immediate, RDMA READ
and 64-bit atomics, acknowledges and retransmits selectively over a
256-packet window, and places payload into host memory cut-through.

## Running the checks

```
make lint test elab
```

`make test` runs every testbench under `dv/unit/` and `dv/top/` on a fixed
seed and ends with one line that counts the passed and failed tests. `make
mutants-ci` runs the mutant rows of the units listed in
`dv/mutants/ci_units.txt`, and `make model` runs the rumur models outside CI.
`.ci/run` installs the packages the checks need and runs all of the above
except the models.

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

Failing tests are listed in `dv/known_issues.txt`, one line each with its
reason.
