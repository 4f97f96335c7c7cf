=====================================
Eboli-HIF Microarchitecture
=====================================

1 Structure
===========

The block is one clock domain (``clk``, 1.876 ns) with one synchronous reset.
It consists of twelve units and a shared library. Each unit is one folder of
``rtl/`` whose top module carries the unit's name. Units connect through
SystemVerilog interfaces with modports (``rtl/if``), and the top module
``ebl_hif`` has flat ports only. The contracts of the internal interfaces are
given in the Eboli-HIF Unit Interfaces document.

The units are listed below.

===============================  =================  ==============================================================
Unit                             Module             Contents
===============================  =================  ==============================================================
Receive parser and checker       ``ebl_rx_parser``  Straddle split, header checks, routing by type
Function and BAR manager         ``ebl_func_mgr``   Function state, BAR decode, function-level reset sequencing
MMIO target and doorbells        ``ebl_mmio``       Host request queue, register bus, AXI4 master, doorbells, completions
MSI-X unit                       ``ebl_msix``       Vector tables, pending bits, masking, ordering gate
Context cache                    ``ebl_ctx_cache``  128 PASID-table entries keyed by function and PASID
TLB                              ``ebl_tlb``        Two-cycle lookup, miss buffer, wakeups, pseudo-LRU, invalidation
Table walker                     ``ebl_walker``     Eight walks, upper-level cache, leaf-line buffer, prefetch
Invalidation and fault unit      ``ebl_inval``      Command rings, invalidation broadcast, epochs, fault rings
DMA requester and tag manager    ``ebl_dma_req``    AXI slave AR/AW/W/B, queues, translation scheduling, splitting, tags
Completion reassembly buffer     ``ebl_cpl_buf``    Completion checks, tag state, data SRAM, order lists, R channel
Transmit arbiter and packer      ``ebl_tx_arb``     Credit gates, deficit round robin, TLP packing
Error logger                     ``ebl_err_log``    Status, first-error capture, controller events
===============================  =================  ==============================================================

The library holds the RAM wrappers ``ebl_ram_1rw`` and ``ebl_ram_1r1w``, a
show-ahead FIFO ``ebl_sync_fifo``, a round-robin arbiter ``ebl_rr_arb`` and a
two-level find-first ``ebl_ffs2``. Only the RAM wrappers hold arrays larger
than 4,096 bits.

2 Datapaths
===========

2.1 Host requests
-----------------

The parser splits each receive beat into at most two TLPs and checks every
header field. Requests go through a small queue to the function manager, which
decodes the BAR and offset, and on to the MMIO target. The target serves
requests in order. Register accesses go over one register bus per owning unit,
window accesses to the AXI4 master, and doorbell writes to the coalescing RAM.
Completions bypass the transmit round robin at strict priority.

2.2 DMA reads
-------------

An AR is linked into its function's queue and its ID's order list in the cycle
it is accepted. The translation scheduler picks functions round robin and
sends one lookup a cycle to the TLB. The head read of a function reserves tags
and 64-byte blocks for its whole burst, writes the static tag contexts and
issues its memory reads on the function's grants. Completions arrive on two
lanes, pass one ordered tag pipeline with the retire lane, are realigned to
address-aligned 64-byte blocks and written to eight single-port banks. A slot
whose chunks are all complete or retired joins the drain, which reads two
blocks a cycle and returns the burst on R.

2.3 DMA writes
--------------

An AW is accepted with the write lines of its whole burst reserved. W beats
are stored in 128-byte lines. The head write of a function is split into
memory writes of at most MPS bytes once it is translated and its last beat is
stored. The packer rotates the address-aligned data into TLP order. The B
response follows the controller's acceptance of the last memory write.

2.4 Translation
---------------

The TLB holds its entries in flops. All entries are compared in the first
cycle and the hit is selected and the pseudo-LRU tree updated in the second.
Misses park in a 16-entry miss buffer and join a walk of the same page. The
walker runs eight walks, reads the context cache and the upper-level cache,
and reads one aligned 64-byte line per table level through internal tags. Leaf
lines are kept in a 16-line buffer, and two adjacent leaf lines in a row start
a prefetch of up to four lines ahead.

2.5 Invalidation
----------------

The invalidation unit reads command lines round robin across functions and
broadcasts each invalidation in one cycle to the TLB, the context cache, the
walker and the DMA requester. It owns the epoch bits and reads the DMA
requester's per-epoch idle flags to run the fence.

3 RAMs
======

RAM wrappers map arrays above 4,096 bits to tiles of the platform's macros
when ``EBL_RAM_MACROS`` is defined, and to flops otherwise. A single-port
array uses the 256 x 256 or 64 x 256 RAM macro and a 1R1W array the 128 x 64
or 64 x 64 register file. Both have one cycle of read latency. The RAMs of
the default build are listed below.

==========================  ========================  =======  ============================
RAM                         Size                      Ports    Macro tiles
==========================  ========================  =======  ============================
Read data                   8 banks of 256 x 512      1RW      16 of 256 x 256
Tag context (static)        576 entries per lane      1R1W     64 x 64 register files
Read and write order slots  256 entries each          1R1W     128 x 64 register files
Write data                  256 lines of 128 bytes    1RW      256 x 256
Function queue descriptors  256 entries               1R1W     128 x 64 register files
MSI-X tables                16 vectors per function   1RW      64 x 256 or flops
Doorbell values             16 per function           1R1W     register files or flops
==========================  ========================  =======  ============================

4 Budgets
=========

The design is sized by the figures below.

====================================================  ===============================================
Item                                                  Figure
====================================================  ===============================================
Datapath                                              128 bytes at 533 MHz, 68.2 GB/s
Link                                                  63.0 GB/s at 32 GT/s x16 with 128b/130b coding
Read issue rate at link rate with 512-byte reads      one memory read per 4.3 cycles
Payload with 64-byte completions                      48.0 GB/s, 1.27 completions a cycle at 90%
Bytes in flight at 1.5 us plus 0.2 us internal        107 KB of the 128 KB buffer
Tags in flight for that at 512 bytes                  209 of 512
Sequential TLB-miss stream                            a 4 KB page every 35 cycles, four leaf lines
                                                      ahead cover 1,120 cycles against 800
Completion timeout detection                          within T of acceptance, answer within 1,000
                                                      cycles after
Quarantine                                            at least 2T after issue
====================================================  ===============================================
