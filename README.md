# Eboli-HIF

Eboli-HIF is the host interface of a PCIe Gen5 x16 GPU compute card. It sits
between the transaction-layer application interface of a licensed PCIe
controller and the GPU fabric, serves one PF and up to 63 SR-IOV VFs, and
translates engine DMA through PASID-tagged page tables in host memory. The RTL
is SystemVerilog in `rtl/`, the testbench in `dv/`, the documents in `doc/`.

## Status

Release 1.0 with changes to the RTL. Host requests are ordered and held per
function, so one function's posted, non-posted or doorbell traffic holds back
no other function. A function whose non-posted requests wait behind its own
unanswered writes while the shared store is crowded has them answered CA after
256 cycles, and register writes reach any one unit at one DW a cycle. A
function's granted TLPs are withdrawn when its bus master enable falls. The
DMA requester holds each function's acceptance by its own backlog, so a
saturating function of any allowed weight meets its deadlines when the
completion timeout is at least the bound of the specification (section 7.4),
and it holds the heads of its read issue lists in flops. Walks that wait for
an internal tag leave the walker's slots, internal tags quarantined by a link
down count against no function's cap, an internal tag is never answered to a
unit that has dropped it, and a completion's length is checked against its
requester's MPS. Every error event of a host request is sent or counted in
ERR_LOST, also when a register read completes beside it. An internal tag
whose grant is withheld is answered to no unit, also when a function reset
marked it first. The block has every
feature of its requirements, built and tested at the top level. One unit
case shows a fault on a host's copy of a completion. A copy of an internal
read's completion that arrives as its tag is allocated again is answered to
the tag's old owner with the old line, and it frees the new read's tag. No other
test shows a data corruption, a lost or duplicated response or a hang. Every unit meets the 533 MHz clock in synthesis
at the default effort, and the whole block at high effort. In one call of `make pnr` every unit meets timing at
both corners after layout, routes without a fault and has its routed netlist
proved equal to the RTL. That fault, the stress case, the storm and random
seeds that stop under Verilator only, and the design weaknesses with their
bounds are listed in the Eboli-HIF Known Issues (`doc/known_issues.rst`).

The table gives each figure with its target and the make target that
measured it. CI size is the length that `make test` runs, full size the
length that `make perf-full` runs. Every figure but the layout's was
measured on the RTL of this commit, and the layout's on RTL that differs
only in two bound checkers, which synthesis does not read. The Eboli-HIF Verification Report (`doc/verification.rst`),
section 2, gives the commit of each run.

| Figure                                   | Target    | Measured                          | Make target   |
|------------------------------------------|-----------|-----------------------------------|---------------|
| Read bandwidth, 512-byte reads, 1.5 us   | 90%       | 96.7% of the link payload (CI size), 99.5% (full size) | `make test`, `make perf-full` |
| TLB-hit baseline of the TLB-miss stream  | 90%       | 100.6% of the link payload (CI size), 100.1% (full size) | `make test`, `make perf-full` |
| Sequential TLB-miss stream               | 90%       | 94.4% of the baseline (CI size), 97.3% (full size) | `make test`, `make perf-full` |
| Page per read (stress case, not a target)| 90%       | 69.7% (CI size), 68.2% (full size) | `make test`, `make perf-full` |
| Injected errors retired and logged       | T + 1,000 cycles | slowest 12,835 of 17,384 cycles (6 errors, CI size), 32,708 of 33,768 (217 errors, full size) | `make test`, `make perf-full` |
| Other functions under 1-in-500 errors    | over 95%  | 97.7% to 99.5% (CI size), 101.9% to 102.5% (full size) | `make test`, `make perf-full` |
| Shares of saturating functions by weight | 95% of weight, no SLVERR | every share at 99.8% of its weight or more, 0 SLVERR (weights 512, 1,024 and 2,048, and 512 and 65,535 at the least timeout) | `make test` |
| Other functions beside one function's host requests | 95%  | 99.2% with 16 window writes of a VF unanswered; 101.6% and 102.9% beside a VF's register writes, to three units in turn and to each of ERR_STATUS, FLT_HEAD and an MSI-X vector control word alone; 95.9% beside a VF's non-posted requests held behind its unanswered writes; doorbells forwarded within 29 cycles and reads answered within 39 beside the unanswered writes | `make test` |
| Long random runs, seeds 101 to 108       | all pass  | 8 of 8 pass                       | `make random-long` |
| Slow-corner slack at 533 MHz             | 0 ps      | each unit alone at the default effort +1 to +608 ps, the whole block at high effort +1 ps (-2 ps at the default effort on commit 8ed18eb), for an ideal clock because the constraints set no clock uncertainty | `make synth` |
| Layout at 533 MHz, both corners, proved  | 12 units  | 12 of 12 pass: setup and hold met at both corners, no router fault, no open net, every routed netlist proved equal to the RTL with no reset assumed; gate level passes | `make pnr` |
| Line and branch coverage                 | 90% each  | 98.8% of lines, 96.7% of branches, 52 of 52 cover points; 8 of 195 runs known (the stress case, the completion copy case, and five storm seeds and one random seed that stop under Verilator only, Known Issues section 2) | `make coverage` |
| Formal proofs                            | tags, blocks, fence | 11 of 11 proofs pass, unbounded | `make formal` |
| Tests                                    | all pass  | 193 of 195 pass, 2 known (the page-per-read stress case, and the completion buffer case of a host's completion copy that meets a new allocation of its tag) | `make test`   |
| Mutants                                  | all caught| 31 rows: 24 killed, 5 proved equal, 2 waived | `make mutants`, `make mutant-equiv` |
| Protocol models                          | pass      | 2 of 2 pass                       | `make model`  |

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
- MMIO target with an AXI4 master, host requests kept in per-function lists
  and doorbell rings so that no function holds back another's, register
  writes posted on the register bus, read-after-write and read-after-doorbell
  ordering held per function, doorbell coalescing, up to eight window reads
  in flight on two read IDs per function with a window timeout, and a write
  timeout that gives up a function's unanswered window writes.
- Error logging that never stalls receive, with every error logged or
  counted as lost in its function's status.
- MSI-X tables and pending bits per function, gated behind earlier DMA writes.
- DMA requester with per-function queues, a pipelined read engine that
  reserves, tags and writes the context of one 512-byte chunk a cycle, eight
  per-bank block free lists, MRRS and MPS splitting, completion timeout and
  tag quarantine on a tick of its own that a lowered timeout never shortens,
  and acceptance held per function at 16 KB of unsent bytes or behind a TLP
  that has waited two deadline ticks at the link.
- Internal tag pool for table and ring reads sized from the function count,
  eight tags per function with one kept from prefetches, and a reservation
  that keeps a tag for every function that holds none.
- Completion reassembly in a 128 KB banked buffer, completions in any order,
  in-order R per AXI ID.
- 64-entry TLB with two-cycle lookup, hit under miss and pseudo-LRU, eight
  parallel table walks with an upper-level cache, eight park entries for
  walks whose function waits for an internal tag, a 32-line leaf-line buffer,
  neighbour fill of every used leaf line, and sequential prefetch up to four
  lines ahead.
- Per-function command rings with INV_PASID, INV_RANGE, INV_FUNC and a WAIT
  fence, and fault rings with MSI-X notification.
- Credit-gated transmit arbiter with deficit-weighted round robin across
  functions. No TLP starts while the link is down, and a TLP granted before
  a link down or a BME fall is dropped and answered to its source.

## Build parameters

The parameters of the top module and their shipped builds are listed below.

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
`N passed, N failed`. Its steps run at once on one pool of `JOBS` job slots
and remove what no later step reads as they go. Before the summary it prints
the disk that each step took under `build/` at its peak. The compiled designs
of the simulator are removed after the last test of their source set, and
`make test TEST_ARGS=--keep-cache` keeps them for reruns by hand. The make
targets are listed below.

| Target       | What it does                                                        |
|--------------|---------------------------------------------------------------------|
| `make lint`  | Verilator `-Wall` and slang on every shipped build                  |
| `make elab`  | synthesis lint: no latch, loop, undriven or multiply driven net     |
| `make test`  | every test in `dv/tests/tests.txt` in the simulator                 |
| `make coverage` | line, branch and cover-point coverage of every test under Verilator |
| `make formal` | the SymbiYosys proofs of `dv/formal`                               |
| `make perf-full` | the measured targets at full size (outside CI)                 |
| `make random-long` | the random test on more seeds for longer (outside CI)        |
| `make model` | the Murphi protocol models with rumur, Debian package `rumur` (outside CI) |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv`                         |
| `make synth` | synthesis and timing of each unit                                   |
| `make pnr`   | layout of each unit at the layout build, with proofs and a gate-level test |
| `make mutant-equiv` | the equivalence proofs of surviving mutants                  |
| `make vectors` | regenerates the TLP header vectors and compares them           |

The team tools and the step each runs are described in the Eboli-HIF Tools
and Flow (`tools/README.rst`).

## Implementation

`make synth` synthesizes the twelve units and the whole block at the default
build for ASAP7 at the slow corner. `make pnr` is the release step and runs
outside CI. The block has 1.5 million cells at the default build, so it is
laid out unit by unit at a reduced build (3 VFs, 32 TLB entries, 128 tags and
a 32 KB buffer), from one flow configuration and one SDC. One call of
`make pnr` lays out the units side by side, the largest first, and records
the commit it ran on. The layout build, the units and the reasons are given
in the Eboli-HIF Synthesis Notes (`syn/README.rst`), and the results in the
Eboli-HIF Verification Report (`doc/verification.rst`), section 10.

On the code of this commit one call of `make pnr` laid out every unit. Every
unit meets setup and hold at both corners, routes without a fault and is
proved equal to the RTL, and the gate-level check passes (Eboli-HIF
Verification Report, section 10). No ECO or metal patch is used, and none is
in the tree.

## Documents

- The Eboli-HIF Host Interface Specification (`doc/interface.rst`) gives the
  ports, registers, tables, rings, errors, deadlines and ordering.
- The Eboli-HIF Microarchitecture (`doc/architecture.rst`) and the Eboli-HIF
  Unit Interfaces (`doc/unit_interfaces.rst`) give the microarchitecture and
  the contracts between units.
- The Eboli-HIF Design Review Record (`doc/design_review.rst`) lists the
  review findings, their fixes and the tests that cover them.
- The Eboli-HIF Protocol Models (`doc/protocol_models.rst`) describes the
  Murphi models of the fence and the tag lifecycle and the rules they fixed.
- The Eboli-HIF Verification Report (`doc/verification.rst`) gives what was
  run and the measured results, and the Eboli-HIF Known Issues
  (`doc/known_issues.rst`) gives what is missing or failing.
- The Eboli-HIF Synthesis Notes (`syn/README.rst`) and the Eboli-HIF Tools
  and Flow (`tools/README.rst`) describe the synthesis and layout setup and
  the tools of each step.
