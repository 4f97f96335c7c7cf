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
``ebl_perf``    The read bandwidth and the TLB-miss stream miss their 90%
                targets (section 3). The error-injection part of the test
                meets its target at the CI size.
==============  ==============================================================

3 Missed targets
================

The measured targets that are not met are listed below with their best
figure and the make target that measured them. The bandwidth figures come
from the CI size of ``ebl_perf``.

The read bandwidth is limited by translation. In the test every read touches
a new 4 KB page, so every read misses the TLB and needs a walk, and each leaf
line serves eight reads. In the bandwidth phase 8,173 lookups gave no hit,
4,000 parks and 4,173 retries, about 7.4 leaf-line reads were in flight, and
only a third of them were used before the leaf-line buffer dropped them. One
read left every 40 cycles against the 6.3 that 90% needs. With all twelve
walk and prefetch slots reading useful lines the walker could reach about
66%, and the cap of four internal tags per function allows about 91% for four
functions, so the target needs a deeper prefetch, a larger leaf-line buffer
or installing all eight entries of a fetched leaf line. A trial with a
32-line buffer and prefetch eight lines ahead reached 23.8%. The read engine
takes six cycles per 512-byte read, which would itself cap the bandwidth at
about 80%.

The timing misses were attacked twice by pipelining in the RTL. The
remaining paths are described in ``syn/README.rst``.

==================================  ===========  ===============================  =====================
Target                              Required     Best measured                    Measured by
==================================  ===========  ===============================  =====================
Read bandwidth, 512-byte reads      90%          14.1% of the link's payload      ``make test``
Sequential TLB-miss stream          90%          85.2% of the TLB-hit throughput  ``make test``
Clock of ``ebl_dma_req``            0 ps slack   -124 ps                          ``make synth``
Clock of ``ebl_cpl_buf``            0 ps slack   -10 ps                           ``make synth``
Clock of the whole block            0 ps slack   -100 ps (-139 ps delivered)      ``make synth``
Layout of every unit                12 units     10 pass, 2 not laid out           ``make pnr``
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

* The internal tag pool has 64 tags and each function may hold four, so
  sixteen functions whose table reads all time out can hold the whole pool
  in quarantine for up to 2T. The protocol model's reservation rule, which
  keeps one tag for every function that holds none, is not built.
* The reset quarantine counts with the completion timeout programmed after
  the reset. It protects against late completions only if software programs
  a timeout at least as long as the one in use before the reset.
* A window read waits for the B responses of its function's earlier window
  writes and doorbells, and while it waits that function's later posted
  requests are held at the head of the posted queue. A GPU unit that never
  answers a window write therefore holds every function's posted requests
  once its function has a window read queued.
* A function's own table prefetches can hold all four of its internal tags
  and delay its demand walk by up to one round trip.
* With the buffer full of ready bursts, a timed-out burst could wait more
  than 1,000 cycles for the drain. No test shows this.
* ``ebl_walker_slots.sv`` holds about 685 lines of logic, over the 600-line
  guide.
* The internal tag manager grants a tag two cycles after taking a request
  without checking that the request is still raised, which the contract of
  the internal tags forbids. The walker withdraws a request when its function
  enters reset, so such a grant would be orphaned until the reset sweep
  retires it. No test reaches it.
* A table read that times out before it is sent now ends its walk with a
  fault, but no test makes a table read wait that long.
* Scattered cold misses are slow: after a function reset, 48 misses 2 MB
  apart at 100 to 300 cycles of latency needed about 2,700 cycles per walk
  slot. The review tests send such misses in waves of eight.
* The DMA requester's error-event port stays idle, because completion
  timeouts are logged by the buffer, which knows whether a tag's data has
  arrived.
