=====================================
Eboli-HIF Known Issues
=====================================

1 Status
========

The block is complete in its units and runs end to end at the top level, but
it is not yet releasable. A release has every feature, no known data
corruption or hang, and meets every measured target. The items below stand
between this state and a release. Each names its reason and, where a test
shows it, the test. A test marked as a known issue in ``dv/tests/tests.txt``
still runs in ``make test`` and is reported as ``KNOWN`` with its reason,
without failing the run.

2 Failing tests
===============

The tests below fail on the design as it stands. They stay in the test list.

================================  ==========================================================
Test                              Reason
================================  ==========================================================
``perf_page_per_read``            Every read touches a new page, a stress case beyond the
                                  workload of the read-bandwidth target. It reaches 14.2%
                                  of the link payload against 90% (section 3).
``perf_miss_stream``              With every descriptor given to the one function, the
                                  cold stream stalls after its first pages, and the reads
                                  queued behind the stall end in SLVERR at the completion
                                  timeout without an error event. The stream keeps
                                  37.6% of the TLB-hit baseline against 90%. With 64
                                  descriptors the same stream keeps 91.0%.
``test_r15_dead_prefetch_lines``  The second function's cold stream keeps 41.1% of its
                                  TLB-hit baseline against 90%, with the same stall as
                                  ``perf_miss_stream``.
``test_r16_pool_vf63``            The TLB-miss stream at 63 VFs keeps 39.9% of its
                                  baseline against 90%, with the same stall.
``test_r13_neighbour_two_flips``  No stale translation is used after WAIT, but from a
                                  release 3 cycles after the commands on, the walk of the
                                  held line is made stale although the range does not
                                  cover its page. Its tag is quarantined, later command
                                  fetches and walks of the function wait for internal
                                  tags, and in the last round a demand read ends in
                                  SLVERR at the completion timeout.
``test_r14_stale_walk_tags``      Two reads whose walks are made stale by INV_PASID four
                                  times end in SLVERR at the completion timeout, and the
                                  WAIT behind them does not complete.
``test_cold_scatter``             48 cold misses 2 MB apart after a function reset take
                                  269 cycles per walk against the bound of 258.
================================  ==========================================================

3 Missed targets
================

The measured targets that are not met are listed below with their best
figure and the make target that measured them. The bandwidth figures come
from the full size of the ``perf_*`` cases.

The read-bandwidth target is met on its workload, sequential streams. The
page-per-read stress case is limited by translation, because every read
misses the TLB and needs a leaf line. At 90% it needs a read every 6.3
cycles, so a leaf line every 200 cycles a stream and about 4.5 lines in flight
a stream against four lines of prefetch. It is therefore bounded near 89%
even with the full translation supply.

The TLB-miss stream misses its target because of the stall described for
``perf_miss_stream`` in section 2. Its TLB-hit baseline reaches the link
payload.

The TLB-miss stream loses most of its margin at the start: the first page
needs two dependent table reads, and a stream starts its prefetch only after
two demanded lines in a row.

The timing misses were attacked twice by pipelining in the RTL. The
remaining paths are described in ``syn/README.rst``.

==================================  ===========  ===============================  =====================
Target                              Required     Best measured                    Measured by
==================================  ===========  ===============================  =====================
Page per read (stress case)         90%          14.7% of the link's payload      ``make perf-full``
Sequential TLB-miss stream          90%          61.4% of the TLB-hit baseline    ``make perf-full``
Clock of ``ebl_dma_req``            0 ps slack   -198 ps (-210 ps delivered)      ``make synth``
Clock of ``ebl_cpl_buf``            0 ps slack   -10 ps                           ``make synth``
Clock of the whole block            0 ps slack   -100 ps (-139 ps delivered)      ``make synth``
Layout of every unit                12 units     10 pass, 2 not laid out           ``make pnr``
==================================  ===========  ===============================  =====================

4 Steps not yet built
=====================

The sign-off steps below are not part of this delivery.

* ``make coverage`` measures line and branch coverage and the test plan's
  cover points, but its full run has not been completed. On the shared
  machine the six top-level builds were still compiling after 28 minutes, so
  the block's figures against the 90% target and the hit counts of the 51
  cover points are not known (Eboli-HIF Verification Report, section 8).
  Until the run completes, the coverage checks of ``make ci`` are not known
  to pass.
* The proof that a tag is never reused while outstanding or quarantined is
  not written. ``ebl_dma_tags`` sizes its internal pool as
  ``int_pool(NF)``, at least 64 tags, with no parameter that shrinks it, so
  a four-tag harness still carries 64 internal tags. The half of "every
  reserved block is freed exactly once" that belongs to the buffer, that the
  drain and the retire lane free each block once, is not proved either. The
  block lists themselves are proved (``ebl_blk``).
* ``make pnr`` (placement and routing, equivalence of the routed netlist, the
  gate-level test from an unknown state) is not set up and fails with a
  message.
* ``make ci`` takes about 18 minutes on eight cores, above the ten-minute
  aim, and will take several times longer on two cores. Most of it is the
  top-level tests, led by the ``perf_*`` cases at their CI size.
* The full-size runs of the measured targets, among them the 100,000-TLP
  error injection, are run by ``make perf-full`` outside CI. Two of its four
  cases fail with the page-per-read and TLB-miss figures of section 3.

5 Design weaknesses
===================

These are known limits of the design that no test fails on yet.

* The reset quarantine counts with the completion timeout programmed after
  the reset. It protects against late completions only if software programs
  a timeout at least as long as the one in use before the reset.
* A window read waits for the B responses of its function's earlier window
  writes and doorbells, and while it waits that function's later posted
  requests are held at the head of the posted queue. A GPU unit that never
  answers a window write therefore holds every function's posted requests
  once its function has a window read queued.
* ``ebl_walker_slots.sv`` holds about 685 lines of logic, over the 600-line
  guide.
* A leaf line is placed in the leaf-line buffer two cycles after its read
  returns. A walk of another page of the line that looks up the buffer in
  those two cycles reads the line again.
* A table read that times out before it is sent now ends its walk with a
  fault, but no test makes a table read wait that long.
* The DMA requester's error-event port stays idle, because completion
  timeouts are logged by the buffer, which knows whether a tag's data has
  arrived.
* Each burst answered SLVERR whole without any tag that is drained ahead of a
  read adds up to 33 cycles to the read's drain bound (Eboli-HIF Host
  Interface Specification, section 11.1), because such a burst holds no
  buffer block but takes one cycle per beat.
* The invalidation unit keeps a ring read request raised while its function
  is held off by the internal pool reservation, so the ring reads of other
  functions wait until a tag of the pool is freed, at most 17 ticks.
