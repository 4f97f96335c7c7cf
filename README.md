# Eboli-HIF

Eboli-HIF is the host interface of a PCIe Gen5 x16 GPU compute card. It sits
between the transaction-layer application interface of a licensed PCIe
controller and the GPU fabric, serves one PF and up to 63 SR-IOV VFs, and
translates engine DMA through PASID-tagged page tables in host memory. The RTL
is SystemVerilog in `rtl/`, the testbench in `dv/`, the documents in `doc/`.

```
                 +---------------------------------------------------------------+
   controller    |                           ebl_hif                             |   GPU fabric
   receive  ---->| rx_parser --> func_mgr --> mmio ------------------------------+|--> MMIO AXI4 master
                 |     |                        |  \--> register buses          ||
                 |     | completions            v                              ||
                 |     +-----------------> cpl_buf ---------------------------- +|--> DMA AXI4 R
                 |                          ^    \--> walker, inval (lines)     ||
                 |                          | contexts, retire                  ||
   engine DMA -->|------------------------> dma_req <--> tlb <--> walker <--> ctx_cache
   AR AW W B     |                          |  ^           ^        ^           ||
                 |                          |  |   inv     |        |           ||
                 |                          |  +---------- inval ---+           ||
                 |                          v               |                   ||
   controller <--| tx_arb <-- DMA reads/writes, walks, rings, faults, msix <----+|<-- interrupt request
   transmit      |   ^ credits           err_log --> error events               |
                 +---------------------------------------------------------------+
```

## Features

- Receive parser that splits two TLPs a beat and checks every header field.
- PF and VF BAR decode, per-function register copies, function-level reset
  that quiesces, drains and retires one function's work.
- MMIO target with an AXI4 master, read-after-write and read-after-doorbell
  ordering held per function, doorbell coalescing, up to eight window reads
  in flight on two read IDs per function with a window timeout, and a write
  timeout that gives up a function's unanswered window writes.
- Error logging that never stalls receive: every error is logged or counted
  as lost in its function's status.
- MSI-X tables and pending bits per function, gated behind earlier DMA writes.
- DMA requester with per-function queues, a pipelined read engine that
  reserves, tags and writes the context of one 512-byte chunk a cycle, eight
  per-bank block free lists, MRRS and MPS splitting, completion timeout and
  tag quarantine on a tick of its own that a lowered timeout never shortens.
- Internal tag pool for table and ring reads sized from the function count,
  eight tags per function with one kept from prefetches, and a reservation
  that keeps a tag for every function that holds none.
- Completion reassembly in a 128 KB banked buffer, completions in any order,
  in-order R per AXI ID.
- 64-entry TLB with two-cycle lookup, hit under miss and pseudo-LRU, eight
  parallel table walks with an upper-level cache, a 32-line leaf-line buffer,
  neighbour fill of every used leaf line, and sequential prefetch up to four
  lines ahead.
- Per-function command rings with INV_PASID, INV_RANGE, INV_FUNC and a WAIT
  fence, and fault rings with MSI-X notification.
- Credit-gated transmit arbiter with deficit-weighted round robin across
  functions. No TLP starts while the link is down, and a TLP granted before
  a link down is dropped and answered to its source.

## Build parameters

| Parameter     | Default | Shipped builds            |
|---------------|---------|---------------------------|
| `NUM_VFS`     | 32      | 0, 32, 63                 |
| `TLB_ENTRIES` | 64      | 32, 64, 128               |
| `NUM_TAGS`    | 512     | 128 (with 32 KB), 512     |
| `RDBUF_BYTES` | 131072  | 32768, 131072             |

The file lists are `rtl/ebl_hif.f` (design), `rtl/ebl_hif_chk.f` (bound
checkers) and `rtl/build_<name>.f` (default, vf0, vf63, tlb32, tlb128,
tag128). The register header for software is `include/ebl_hif_regs.h`.

## Running

The test command is `make ci`, which runs lint, the tests, the synthesis lint,
coverage, the formal proofs and the mutants and ends with a line
`N passed, N failed`. The targets are:

| Target       | What it does                                                        |
|--------------|---------------------------------------------------------------------|
| `make lint`  | Verilator `-Wall` and slang on every shipped build                  |
| `make elab`  | synthesis lint: no latch, loop, undriven or multiply driven net     |
| `make test`  | every test in `dv/tests/tests.txt` in the simulator                 |
| `make coverage` | line, branch and cover-point coverage of every test under Verilator |
| `make formal` | the SymbiYosys proofs of `dv/formal`                               |
| `make perf-full` | the measured targets at full size (outside CI)                 |
| `make random-long` | the random test on more seeds for longer (outside CI)        |
| `make model` | the Murphi protocol models (outside CI)                             |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv`                         |
| `make synth` | synthesis and timing of each unit                                   |
| `make pnr`   | layout of each unit at the layout build, with proofs and a gate-level test |
| `make mutant-equiv` | the equivalence proofs of surviving mutants                  |
| `make vectors` | regenerates the TLP header vectors and compares them           |

The team tools and the step each runs are described in `tools/README.rst`.

## Implementation

`make synth` synthesizes the twelve units and the whole block at the default
build for ASAP7 at the slow corner. `make pnr` is the release step and runs
outside CI. The block has 1.5 million cells at the default build, so it is
laid out unit by unit at a reduced build (3 VFs, 32 TLB entries, 128 tags and
a 32 KB buffer), from one flow configuration and one SDC. One call of
`make pnr` lays out the units side by side, the largest first, and records
the commit it ran on. The layout build, the units and the reasons are given
in `syn/README.rst`, and the results in `doc/verification.rst`.

`make pnr` has not been run on the present RTL. The layout results in
`doc/verification.rst` come from earlier RTL, run step by step: eleven units
passed layout and their proofs, and the DMA requester left router
violations beside its register files, which are now kept away from the core
edge. The whole block misses the clock by 68 ps in synthesis, on a path
inside the DMA requester's descriptor store.

## Documents

- `doc/interface.rst`: the specification of ports, registers, tables, rings,
  errors, deadlines and ordering.
- `doc/architecture.rst` and `doc/unit_interfaces.rst`: the microarchitecture
  and the contracts between units.
- `doc/design_review.rst`: review findings, fixes and the tests that cover them.
- `doc/protocol_models.rst`: the Murphi models of the fence and the tag
  lifecycle and the rules they fixed.
- `doc/verification.rst` and `doc/known_issues.rst`: what was run, the
  measured results, and what is missing or failing.

## Measured results

These figures were measured on the present design, each with the make
target named. The block is not yet releasable: the rows whose figure misses
its target, or that were not run on the present RTL, are listed with the
rest of what is missing in `doc/known_issues.rst`. CI size is the length
that `make test` runs, full size the length that `make perf-full` runs.

| Figure                                   | Target    | Measured                          | Make target   |
|------------------------------------------|-----------|-----------------------------------|---------------|
| Read bandwidth, 512-byte reads, 1.5 us   | 90%       | 94.8% of the link payload (CI size) | `make test` |
| TLB-hit baseline of the TLB-miss stream  | 90%       | 100.6% of the link payload (CI size) | `make test` |
| Sequential TLB-miss stream               | 90%       | 96.8% of the TLB-hit baseline (CI size) | `make test` |
| Page per read (stress case, not a target)| 90%       | 68.6% of the link payload (CI size) | `make test` |
| Injected errors retired and logged       | T + 1,000 cycles | slowest 15,355 of 17,384 cycles, 12 errors (CI size) | `make test` |
| Other functions under 1-in-500 errors    | over 95%  | 99.3% to 101.6% (CI size)         | `make test`   |
| Full-size runs                           | as above  | not run on the present RTL        | `make perf-full` |
| Long random runs, seeds 101 to 108       | all pass  | 8 of 8 pass                       | `make random-long` |
| Slow-corner slack at 533 MHz             | 0 ps      | the whole block -68 ps; the changed units synthesized alone meet it | `make synth` |
| Layout at 533 MHz, both corners, proved  | 12 units  | not run on the present RTL        | `make pnr`    |
| Line and branch coverage                 | 90% each  | 98.9% of lines, 96.2% of branches, 51 of 51 cover points; 2 of 103 runs stop under Verilator (listed) | `make coverage` |
| Formal proofs                            | tags, blocks, fence | 11 of 11 proofs pass, unbounded | `make formal` |
| Tests                                    | all pass  | 102 of 103 pass, 1 known issue (5 of them passed only when run again with a longer wall-clock limit) | `make test`   |
| Mutants                                  | all caught| 30 rows: 23 killed, 5 proved equal, 2 waived | `make mutants` |

`doc/verification.rst` says what was run and what was not.
