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

==============  ==============================================================
Test            Reason
==============  ==============================================================
``ebl_perf``    The read bandwidth misses its 90% target (section 3). The
                TLB-miss stream (90.6%) and the error-injection part of
                the test meet their targets at the CI size.
==============  ==============================================================

The error-path and random tests below fail as well. Each failure is given
with what the test did, what the specification requires and what was seen.

=============================  ==================================================================
Test                           Reason
=============================  ==================================================================
``test_fairness_weights``      Three VFs with DRR weights 512, 1024 and 2048 saturate the
                               transmit side with 512-byte writes and reads. With writes alone
                               they get 14.3%, 28.5% and 57.2% of the DMA bytes, as their
                               weights give. With reads and writes mixed they get 23.1%, 36.7%
                               and 40.2% (8.7%, 41.3% and 50.0% of the link bytes), so the
                               weight-4 function keeps only 70% of its share. Reads make 90%,
                               62% and 57% of their bytes, so the reads of the weight-1
                               function are not held back by its weight.
``ebl_random_s1`` to ``_s4``   The walker's checker reports ``a_open_room`` and then
                               ``a_answer_once`` a few thousand cycles into the traffic, also
                               with faults, completion errors, invalidations and resets left
                               out (``+no_inv +no_events +no_inject +no_faults``), with one
                               PASID and 4 KB pages only. It needs four functions with three
                               requests each at once (``+active=8``). Three or fewer pass. A
                               walk must be answered exactly once.
``ebl_random_s1`` to ``_s4``   An interrupt request of a vector whose message still waits for
                               earlier DMA writes gets a second message, sent after the first.
                               The specification requires one message for requests of a
                               pending vector, sent after the writes of all of them.
``ebl_random_s2`` and ``_s3``  From a random initial state the MSI-X checker's
                               ``a_ready_init`` fails in the first cycle of reset.
=============================  ==================================================================

3 Missed targets
================

The measured targets that are not met are listed below with their best
figure and the make target that measured them. The bandwidth figures come
from the CI size of ``ebl_perf``.

The read bandwidth is limited by translation. In the test every read touches
a new 4 KB page, four functions in turn. Neighbour fill lets one leaf line
serve eight reads, but the DMA requester looks up the next pages of a line
before their neighbour installs reach the TLB, so most pages still miss, park
and take a walk that is answered from the leaf-line buffer. In the bandwidth
phase the 4,000 reads made 2,287 walks, 2,176 of them answered from the
buffer, 2,651 parks, 1,158 retries and 666 table reads. A retried lookup goes
to the back of its function's list while the function's reads leave in
order, so a retry near the head of a queue holds back the reads behind it.
One read left every 15 cycles against the 6.3 that 90% needs. The cap of four
internal tags per function leaves three prefetches in flight per stream,
against the five that a line every 200 cycles needs at this round trip. A
trial with eight internal tags per function reached 45.4%.

The timing misses were attacked twice by pipelining in the RTL. The
remaining paths are described in ``syn/README.rst``.

==================================  ===========  ===============================  =====================
Target                              Required     Best measured                    Measured by
==================================  ===========  ===============================  =====================
Read bandwidth, 512-byte reads      90%          14.1% of the link's payload      ``make test``
Sequential TLB-miss stream          90%          85.2% of the TLB-hit throughput  ``make test``
Clock of the whole block            0 ps slack   -100 ps (-139 ps delivered)      ``make synth``
==================================  ===========  ===============================  =====================

4 Steps not yet built
=====================

The sign-off steps below are not part of this delivery.

* Line and branch coverage (90%) and the test plan's cover points are not
  measured. The testbench compiles under Verilator, but no coverage target
  exists yet.
* The SymbiYosys proofs (tags never reused while outstanding and every
  reserved block freed exactly once, at four tags and four TLB entries, and
  the fence admitting no stale TLP) are not written. The fence and the tag
  lifecycle are covered only by the Murphi models and by simulation.
* ``make pnr`` (placement and routing, equivalence of the routed netlist, the
  gate-level test from an unknown state) is not set up and fails with a
  message.
* ``make ci`` takes about 18 minutes on eight cores, above the ten-minute
  aim, and will take several times longer on two cores. Most of it is the
  top-level tests, led by ``ebl_perf`` at its CI size.
* The full-size runs of the measured targets (``+full``), among them the
  100,000-TLP error injection, are not part of any make target and were not
  run.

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
