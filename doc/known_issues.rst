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
a new 4 KB page, four functions in turn. Neighbour fill lets one leaf line
serve eight reads, but the DMA requester looks up the next pages of a line
before their neighbour installs reach the TLB, so most pages still miss, park
and take a walk that is answered from the leaf-line buffer. A lookup that
finds its function at the parked-miss cap is retried from the back of the
function's list while the function's reads leave in order, so a retry near
the head of a queue holds back the reads behind it. The cap of four internal
tags per function leaves three prefetches in flight per stream, against the
five that a line every 200 cycles needs at this round trip. The read engine
takes six cycles per 512-byte read, which would itself cap the bandwidth at
about 80%.

The TLB-miss stream loses most of its margin at the start: the first page
needs two dependent table reads, and a stream starts its prefetch only after
two demanded lines in a row.

The timing misses were attacked twice by pipelining in the RTL. The
remaining paths are described in ``syn/README.rst``.

==================================  ===========  ===============================  =====================
Target                              Required     Best measured                    Measured by
==================================  ===========  ===============================  =====================
Read bandwidth, 512-byte reads      90%          31.2% of the link's payload      ``make test``
Sequential TLB-miss stream          90%          88.1% of the TLB-hit throughput  ``make test``
Clock of ``ebl_dma_req``            0 ps slack   -198 ps (-210 ps delivered)      ``make synth``
Clock of ``ebl_cpl_buf``            0 ps slack   -10 ps                           ``make synth``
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

* The internal tag pool has 64 tags and each function may hold four, so
  sixteen functions whose table reads all time out can hold the whole pool
  in quarantine for up to 2T. The protocol model's reservation rule, which
  keeps one tag for every function that holds none, is not built.
* The reset quarantine counts with the completion timeout programmed after
  the reset. It protects against late completions only if software programs
  a timeout at least as long as the one in use before the reset.
* Under a sustained flood of malformed TLPs, two a beat, the parser's event
  queue can fill. An event that finds it full is dropped without setting
  ERR_LOST.
* Window reads are served one at a time, so a slow GPU register read delays
  every function's later non-posted host requests.
* A leaf line is placed in the leaf-line buffer two cycles after its read
  returns. A walk of another page of the line that looks up the buffer in
  those two cycles reads the line again.
* With the buffer full of ready bursts, a timed-out burst could wait more
  than 1,000 cycles for the drain. No test shows this.
* The internal tag manager grants a tag two cycles after taking a request
  without checking that the request is still raised, which the contract of
  the internal tags forbids. The walker withdraws a request when its function
  enters reset, so such a grant would be orphaned until the reset sweep
  retires it. No test reaches it.
* A table read that times out before it is sent now ends its walk with a
  fault, but no test makes a table read wait that long.
* The DMA requester's error-event port stays idle, because completion
  timeouts are logged by the buffer, which knows whether a tag's data has
  arrived.
