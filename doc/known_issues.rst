=====================================
Eboli-HIF Known Issues
=====================================

1 Status
========

The block is complete in its units and runs end to end at the top level, but
it is not yet releasable. A release has every feature, no known data
corruption or hang, meets every measured target and closes timing. The items
below stand between this state and a release. Each names its reason and,
where a test shows it, the test. A test marked as a known issue in
``dv/tests/tests.txt`` still runs in ``make test`` and is reported as
``KNOWN`` with its reason, without failing the run. A coverage run, cover bin
or figure listed in ``dv/cover/known.txt`` is reported the same way by
``make coverage``.

No test shows a data corruption or a hang of the design, and each weakness
of section 5 is bounded. What remains is whole-block timing, the layout of
the present RTL and the full-size runs named below.

2 Failing tests
===============

The tests below fail on the design as it stands or have not been run on it.
They stay in their test lists, ``dv/tests/tests.txt`` for ``make test`` and
``dv/tests/tests_full.txt`` for ``make perf-full``.

==========================  ================================================================
Test                        Reason
==========================  ================================================================
``perf_page_per_read``      Every read touches a new 4 KB page, a stress case beyond the
                            workload of the read-bandwidth target. It reaches 68.6% of the
                            link payload in ``make test`` and reached 67.4% at full size
                            on an earlier RTL (``perf_page_per_read_full``), against 90%
                            (section 3).
``perf_err_inject_full``    Not run on the present case. With the earlier case, whose one
                            issue loop held back every function behind the one slowed by
                            its own errors, the other functions kept 87.6% to 87.7% at
                            full size. The CI size of the present case, with one read
                            engine per function and both passes started from invalidated
                            translations, keeps 99.3% to 101.6% (``perf_err_inject``).
==========================  ================================================================

``make random-long``, which runs outside CI, was run on seeds 101 to 108 of
the random test on the present RTL, and every seed passes (Eboli-HIF
Verification Report, section 3).

3 Missed targets
================

The measured targets that are not met are listed below with their best
figure and the make target that measured it.

The page-per-read stress case is limited by translation. Every read misses
the TLB and needs a leaf line, so at 90% a stream needs a leaf line every 200
cycles and about 4.5 lines in flight at the 1.5 us round trip, against four
lines of prefetch. It is bounded near 89% even with a perfect translation
supply. The DMA requester also looks up the next pages of a line before their
neighbour installs reach the TLB, so most of those pages park and are
answered from the leaf-line buffer instead of hitting. The read-bandwidth
target itself, on sequential streams, and the TLB-miss stream are met
(``perf_read_bw`` and ``perf_miss_stream``).

Every unit meets the clock when synthesized alone. The whole block misses it
by 68 ps (``make synth`` of ``ebl_hif`` alone). The path from the DMA
requester's tick count into its read issue lists, which missed by 194 ps
before, is gone because the deadline flags are now registered a cycle
ahead. The worst path now runs inside the descriptor store of the DMA
requester, from its stopped flags to the next head it selects
(``u_dma_req.u_desc.stopped`` to ``u_dma_req.u_desc.next_xr``), 51 cells
deep. It has not been fixed yet.

The DMA requester does not pass layout at the layout build after two
complete runs, both on earlier RTL. The first missed the clock at the slow
corner by 79 ps and left 433 router violations, mostly spacing faults on M4.
The second met setup and hold by the repair on the routed layout, but the
router left 2,058 violations on M4 beside register-file macros at the top
edge of the core. Its macros are now kept 20 um from other cells and 25 um
inside the core edge, which has not been laid out yet.

==================================  ===========  ======================================  =====================
Target                              Required     Best measured                           Measured by
==================================  ===========  ======================================  =====================
Page per read (stress case)         90%          68.6% of the link's payload             ``make test``
Clock of the whole block            0 ps slack   -68 ps, every unit alone meets it       ``make synth``
Layout of every unit                12 units     11 pass on earlier RTL, DMA requester   ``make pnr``
                                                 -79 ps
==================================  ===========  ======================================  =====================

4 Sign-off steps not complete
=============================

The sign-off steps below have not been run on the present RTL, or not
completely.

* ``make coverage`` was run again after the mends below, on its own, and
  reached 98.9% of lines and 96.2% of branches with all 51 cover points.
  Two runs stop under Verilator and are listed in ``dv/cover/known.txt``.
  ``dma_quar_lowered`` reaches its 400,000-cycle watchdog, though it passes
  in the simulator in 28 s. ``test_fairness_weights`` fails its share check
  under Verilator: with reads and writes mixed, the function of weight 2048
  moved 53.9% of the DMA bytes, 94.4% of its 57.1% share against the 95%
  the case requires. It passes in the simulator, and it passed under
  Verilator on the earlier design, so this is a regression whose cause has
  not been found. In the one run of ``make ci`` every top-level run of the
  default build but the earliest stopped under Verilator on a null handle
  in the error-injection case's read engines, and two exclusion lines no
  longer stood on their ``default`` arms. Both are mended.
* ``make ci`` was run once, on the integrated design before the mends named
  in the Eboli-HIF Verification Report, section 2, and printed 139 passed
  and 15 failed. Five tests stopped at the 300 s wall-clock limit while
  ``make random-long`` ran beside it. They passed when run again alone, and
  now have the 900 s limit of the link-down cases. It has not been run
  again on the final commit.

* ``make pnr`` has not been run on the present RTL, in one call or by steps.
  The layout rows of the Eboli-HIF Verification Report, section 10, come
  from earlier RTL of every unit. The DMA requester, the completion buffer,
  the transmit arbiter, the MMIO target, the invalidation unit and the error
  logger have changed since.
* ``make synth`` was run on the present RTL for the whole block alone. The
  unit rows of its table come from earlier RTL, and the units changed since
  were synthesized alone after their changes (Eboli-HIF Verification Report,
  section 7).
* ``make perf-full`` was not run on the present RTL. The read-bandwidth and
  TLB-miss cases at full size were run with the completion buffer's queue
  change alone (99.2% of the link payload, and 100.1% and 99.0% of the
  baseline), and the page-per-read and error-injection cases at full size
  were not run after the changes.

5 Design weaknesses
===================

These are known limits of the design that no test fails on yet. Each is
bounded, and none loses, duplicates or corrupts a response.

* The block keeps no completion timeout across ``rst_n``, so the reset
  quarantine is timed with the value that software writes during it. A
  driver that programs a smaller timeout after ``rst_n`` than the one in use
  before it shortens the quarantine of the reads issued before the reset.
  The specification makes this the driver's duty (Eboli-HIF Host Interface
  Specification, section 9). A function reset, a timeout and a link down
  keep the quarantine of every tag at 17 ticks of the timeout of its issue.
* A function with 16 window writes and doorbells waiting for their B
  response holds the head of the shared posted queue, when its next request
  is a window write, or the doorbell output, when it is a doorbell, for
  every function. The hold ends at the first B response or at the window
  write timeout, at most 73,729 cycles with the reset value of WIN_TIMEOUT.
  The posted queue has no storage per function, and no test covers this
  case.
* A GPU port that holds ``m_axi_awready`` or ``m_axi_wready`` low stalls the
  window writes and doorbells of every function, because the write channel
  is shared and has no timeout of its own.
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
  Microarchitecture, section 3.12, and checked by simulation only. The
  weight-4 function of ``test_fairness_weights`` keeps 97% of its share with
  reads and writes mixed, against the 95% that the test requires.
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
  per function. In the earlier error-injection measurement a function held
  behind its own timeouts took up to 128 of them. No loss to another
  function was seen with the functions issuing independently.
* In the error-injection case a second pass without any error ran up to 3.6%
  slower for some functions than the first (30,000 reads, a probe run), with
  a function repeatedly at its eight parked TLB misses. Some translation
  state left by the first pass is suspected, and the cause has not been
  found. It takes part of the 5% that the target allows.
* An MMIO completion still queued in the MMIO target when the link comes up,
  because its function's reset has not ended, can be sent on the new link.
* The reference model takes an interrupt request raised more than 20 TLPs
  before a message of its vector as served by it. The specification gives
  no such bound, so the link-down cases raise one request per function and
  round to stay clear of it.
