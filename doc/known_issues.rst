=====================================
Eboli-HIF Known Issues
=====================================

1 Status
========

The block has every feature of its requirements, built and tested at the
top level. No test shows a data corruption, a lost or duplicated response or
a hang of the design. It is not released, because a release passes
``make pnr`` and meets the clock, and two units fail layout on router
violations while the whole block misses the clock by 15 ps in synthesis
(section 3). The rest of what it carries is a stress case beyond the
measured targets, a case that falls short under Verilator because of its
testbench, and design weaknesses with their bounds.

A test marked as a known issue in ``dv/tests/tests.txt`` still runs in
``make test`` and is reported as ``KNOWN`` with its reason, without failing
the run. A coverage run listed in ``dv/cover/known.txt`` is reported the same
way by ``make coverage``.

2 Failing tests
===============

The tests below fail on the design as it stands. They stay in their test
lists, ``dv/tests/tests.txt`` for ``make test`` and
``dv/tests/tests_full.txt`` for ``make perf-full``, or in
``dv/cover/known.txt`` for ``make coverage``.

==============================  ================================================================
Test                            Reason
==============================  ================================================================
``perf_page_per_read``          Every read touches a new 4 KB page, a stress case beyond the
                                workload of the read-bandwidth target. It reaches 68.6% of the
                                link payload at the CI size and 67.7% at full size
                                (``perf_page_per_read_full``), against 90% (section 3).
``test_fairness_weights``       Passes in ``make test``. Under Verilator in ``make coverage``
                                the function of weight 2,048 keeps 94.4% of its share against
                                the 95% that the case requires. The testbench's DMA master stops
                                picking behind a function at its write-line quota that has two
                                requests on one ID, so that function has no TLP ready for 900 to
                                1,140 cycles of each 30,000-cycle window and does not saturate.
                                The simulator shows the same at seed 2. With the pick corrected
                                every function saturates and the shares follow the weights, but
                                the writes of the weight-512 function then pass their deadline
                                (Eboli-HIF Design Review Record, C11 and C12).
==============================  ================================================================

3 Missed targets
================

The measured targets that are not met are listed below with their best
figure and the make target that measured it.

==================================  ===========  ======================================  =====================
Target                              Required     Best measured                           Measured by
==================================  ===========  ======================================  =====================
Clock of the whole block            0 ps slack   -15 ps, every unit alone meets it       ``make synth``
Layout of every unit                12 units     10 pass, 9 of them in one call, 2 fail  ``make pnr``
Page per read (stress case)         90%          67.7% of the link's payload             ``make perf-full``
==================================  ===========  ======================================  =====================

Every unit meets the clock of 1,876 ps when synthesized alone, and the whole
block misses it by 15 ps (``make synth``). The worst path runs from a quiesce
flag of the function manager through the transmit arbiter's grant into the
read issue lists of the DMA requester, where the grant pops a function's list
and reads its next link from the link RAM in the same cycle
(``u_func_mgr.quiesce`` to ``u_dma_req.u_rd_path.u_rd_issue.link_func``,
49 cells). Two earlier worst paths were fixed in the RTL. The path from the
tick count into the read issue lists (-194 ps) is gone because its deadline
flags are now registered a cycle ahead. The path from the descriptor store's
stopped flags into its next read head (-68 ps) is gone because the descriptors
behind each head are now held in flops. This third path is not fixed. Holding
the third entry of each issue list in flops, as the second already is, or
registering the open flags of the functions a cycle ahead would take the link
RAM read off the grant.

The page-per-read stress case is limited by translation. Every read misses
the TLB and needs a leaf line, so at 90% a stream needs a leaf line every 200
cycles and about 4.5 lines in flight at the 1.5 us round trip, against four
lines of prefetch. It is bounded near 89% even with a perfect translation
supply. The DMA requester also looks up the next pages of a line before their
neighbour installs reach the TLB, so most of those pages park and are
answered from the leaf-line buffer instead of hitting. The read-bandwidth
target itself, on sequential streams, and the TLB-miss stream are met
(``perf_read_bw`` and ``perf_miss_stream``).

Three of the twelve units failed layout in the one call of ``make pnr``:
the invalidation unit, the DMA requester and the completion buffer. Every
other check of the run passed for them, their routed netlists included,
which were proved equal to the RTL. In each the router left violations on
M4 beside the pins of register-file macros, in narrow strips along the edge
of a macro that the macro placer had set beside another macro or against
the core edge, and the final extraction refused the layout because of the
shorts among them. The completion buffer then passed every check in a
second run with its register files kept 20 um from other cells and 25 um
inside the core edge, which the Makefile now sets. ``make pnr`` in one call
has not been run with that setting. The best figures of the two units that
still fail are given below (Eboli-HIF Verification Report, section 10).

=================  ================================================================
Unit               Best layout
=================  ================================================================
``ebl_inval``      470 router violations on the release RTL. It routed clean on
                   earlier RTL with a 20 um macro halo, and a trial at 30%
                   utilization left 650. Its 125 um die cannot also keep the
                   macros 25 um inside the core edge.
``ebl_dma_req``    317 router violations, 27 of them shorts, with -0.02 ps of setup
                   and +15.6 ps of hold slack after the repair on the routed layout
                   (25% utilization, macros 20 um from other cells and 25 um inside
                   the core edge). Earlier runs left 433 (and missed setup by 79 ps),
                   2,058 and 1,283.
=================  ================================================================

The DMA requester has had two runs with the halo and the inset, and the
invalidation unit two on the release RTL. Joining narrow register files into
wider ones, which would cut the 30 macros of the DMA requester, does not suit
its descriptor store, whose arrays share a read address but are written at
different addresses in one cycle. The remaining cure is in the floorplan, with
a channel between macros and macro orientations that keep their pins away from
a neighbour or the edge.

4 Sign-off steps
================

Every sign-off step was run on the release RTL, and each result is given in
the Eboli-HIF Verification Report, section 2. ``make lint``, ``make test``,
``make elab``, ``make coverage``, ``make formal`` and ``make mutants`` ran in
one ``make ci`` on commit 2ad90fd. ``make pnr``, ``make synth``,
``make random-long``, ``make perf-full``, ``make model``, ``make vectors``
and ``make mutant-equiv`` ran on commit 98ab044, which differs from 2ad90fd
in documents, in the files of four new top-level tests and in the shared
set-up of the closure, link-down and read-rate tests, none of which these
steps read. The commits after 2ad90fd change documents and the layout
setting of the completion buffer. ``make pnr`` has not been run in one call
with that setting.

``make ci`` aims at half an hour on the CI machine. It took 3,163 s on the
shared eight-core machine here with layout runs beside it, 2,693 s without
them, and 3,076 s on the CI machine at the last measurement, on an earlier
design and before its steps shared one pool of job slots. Its time on the CI
machine has not been measured on the release RTL. The coverage step is the
longest (3,155 s here), and it already builds one binary for each top-level
build, which all the tests of that build share.

5 Design weaknesses
===================

These are known limits of the design that no test fails on. Each is bounded,
and none loses, duplicates or corrupts a response.

* The block keeps no completion timeout across ``rst_n``, so the reset
  quarantine is timed with the value that software writes during it. A
  driver that programs a smaller timeout after ``rst_n`` than the one in use
  before it shortens the quarantine of the reads issued before the reset.
  The specification makes this the driver's duty (Eboli-HIF Host Interface
  Specification, section 9). A function reset, a timeout and a link down
  keep the quarantine of every tag at 17 ticks of the timeout of its issue.
* A window read waits only for its own function's window writes and
  doorbells, and a window write left unanswered is given up at the window
  write timeout. A function with 16 window writes and doorbells waiting for
  their B response still holds the head of the shared posted queue, when its
  next request is a window write, or the doorbell output, when it is a
  doorbell, for every function. The hold ends at the first B response or at
  the window write timeout, at most 73,729 cycles with the reset value of
  WIN_TIMEOUT. The posted queue has no storage per function.
* A GPU port that holds ``m_axi_awready`` or ``m_axi_wready`` low stalls the
  window writes and doorbells of every function for as long as it does so,
  because the write channel is shared and an AXI transfer once offered
  cannot be withdrawn. Reads, DMA and the other functions' non-posted
  requests go on, and the stall ends when the port takes the transfer.
* A second window write timeout of a function before the event of the first
  has been sent is merged into that event.
* A leaf line is placed in the leaf-line buffer two cycles after its read
  returns. A walk of another page of the line that looks up the buffer in
  those two cycles reads the line again.
* Each burst answered SLVERR whole without any tag that is drained ahead of a
  read adds up to 33 cycles to the read's drain bound (Eboli-HIF Host
  Interface Specification, section 11.1), because such a burst holds no
  buffer block but takes one cycle per beat.
* The transmit arbiter grants one source at most every other cycle, so one
  function's reads leave at one MRd every two cycles at most, although the
  read engine and its issue lists give one a cycle (``dma_rd_rate``). This
  is above the one every 4.3 cycles that the link carries.
* The fairness bound on shares by weight (Eboli-HIF Host Interface
  Specification, section 7.4) is derived by hand in the Eboli-HIF
  Microarchitecture, section 3.12, and checked by simulation only, in the
  transmit arbiter's testbench on every interval of every phase.
* A function whose DRR_WEIGHT is below the largest reservation is not
  covered by the link-sharing bound (Eboli-HIF Host Interface
  Specification, section 7.4). Behind posted credits for one maximum TLP
  each of its 512-byte writes waits for several raises, and in
  ``test_small_weight_deadline``, at a completion timeout of 8,192 cycles,
  one of 70 such writes passed its deadline and was answered SLVERR.
* At the full link rate with completions in random order, the six-entry bank
  write queues of the completion buffer refuse the receive lanes in about 5%
  of cycles, by the calculation of the Eboli-HIF Microarchitecture, section
  3.7. The controller delivers what was held back at the datapath rate, and
  the read-bandwidth targets are met at both sizes.
* The 256 read order slots of the completion buffer are shared with no cap
  per function. In an earlier error-injection measurement a function held
  behind its own timeouts took up to 128 of them. No loss to another
  function was seen with the functions issuing independently.
* A second pass of the error-injection case over the same addresses, started
  without invalidating translations, ran up to 3.6% slower for some
  functions than the first (30,000 reads, a probe run), with a function
  repeatedly at its eight parked TLB misses. The cause has not been found.
  Both passes of the case now start from invalidated translations.
* An MMIO completion still queued in the MMIO target when the link comes up,
  because its function's reset has not ended, can be sent on the new link.
  The host then handles it as an unexpected completion.
* A write cut off by its deadline while its memory writes are being sent
  keeps the memory writes it has started (Eboli-HIF Host Interface
  Specification, section 11). The reference model takes a memory write when
  its last beat is sent, not when its first is, so a write cut off between
  the two would be reported as a memory write owned by no live write. No
  committed test reaches that case (Eboli-HIF Design Review Record, C12).
* A function holds at most eight internal tags, quarantined ones included
  (Eboli-HIF Host Interface Specification, section 11.3). A function whose
  table reads are in flight at several link downs in a row can have all eight
  in quarantine, each until seventeen quarantine ticks after its issue. Its
  walks then wait for the first tag to leave quarantine, and a DMA request
  that waits for such a walk ends SLVERR at its own deadline. Other functions
  are not delayed. ``test_link_wr_pick`` takes the link down four times about
  3,300 cycles apart and expects every request of the other functions to end
  OKAY. It passes on its listed seed, and with the simulator on seeds 2 to 12
  it failed on six (2, 4, 5, 9, 11 and 12) for this reason, with each failing
  request answered at its deadline tick. With the link up held back by 18,500
  cycles in each round, the failing seeds 2, 4 and 5 pass.
* The reference model takes an interrupt request raised more than 20 TLPs
  before a message of its vector as served by it. The specification gives
  no such bound, so the link-down cases raise one request per function and
  round to stay clear of it.
* The cycle model of the protocol models took 35 s on a quiet machine, 134 s
  under a load average near 20 and reached its 300 s limit under a load
  average near 56 (``make model``). Its limit is met only on a machine that
  is not heavily loaded.
