=====================================
Eboli-HIF Design Review Record
=====================================

1 Scope
=======

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. Their task was to break the plan with concrete
cases worked step by step. A second reading of the plan added six cases. Each
finding that held is recorded below with its failing case, its severity, the
fix in the design and the test or run that covers it. The tests are named as
in ``dv/tests/tests.txt``, and their results are given in the Eboli-HIF
Verification Report.

2 First review
==============

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - No.
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R1
     - High
     - A cold-page read of ID 3 waits on a walk while 32 hot reads of ID 3
       reserve every block and wait behind it, so the old read gets SLVERR at
       its deadline.
     - Function queues in acceptance order, translation out of order,
       whole-burst reservation at the queue head, quotas of at least one
       maximum burst, and an ID busy in another function waits at the port.
     - ``test_r1_cold_head`` at the default build and
       ``test_r1_cold_head_tag128`` at 128 tags with 32 KB
   * - R2
     - High
     - INV(P) flips a one-bit epoch, INV(Q) flips it back, and WAIT sees the
       old epoch empty while a read translated through P is still queued.
     - Per-function epoch, an invalidation flips only when the non-current
       count is zero, WAIT completes when it is zero.
     - ``test_fence_inv_inv_wait``, the fence and epoch models of
       ``make model``
   * - R3
     - Medium
     - A lost completion of VF1 holds its reads for T and a global fence
       makes VF2's WAIT wait too.
     - Per-function epochs and counts, and a ring that must wait is parked
       while the others are served.
     - ``test_fence_independent``
   * - R4
     - High
     - Two 64-byte completions of one tag in one beat read the same received
       map and one update is lost.
     - Dynamic tag state in flops with a two-lane merge and forwarding, and
       the static context written once.
     - ``cpl_buf_unit`` (same-tag pairs in one beat and back to back)
   * - R5
     - High
     - A tag freed after FLR is reused and the late completion of the old
       request fills the new read with OKAY.
     - Issue stamp per tag, quarantine until 17 ticks after issue, and a
       link partner bound of 2T after issue.
     - ``test_late_cpl_after_flr``
   * - R6
     - High
     - A walk dropped by FLR frees its tag at once and the old leaf-line
       completion is taken for the next walk.
     - Internal tags from a 64-tag pool in the same tag manager, with the
       same pipeline and quarantine.
     - ``test_flr_walk_late_cpl``
   * - R7
     - High
     - A parked write, an interrupt, then a rejected write that retires at
       once lets the MSI-X message pass the parked write's MWr.
     - Writes retire only at the function's queue head, so the retired count
       advances in acceptance order.
     - ``test_msix_after_parked_write``
   * - R8
     - High
     - One VF's parked misses fill the miss buffer and stall every function's
       lookups.
     - Per-function untranslated lists scheduled round robin, at most four
       parked misses and two walks per function, retry instead of stall.
     - ``test_miss_isolation``
   * - R9
     - Medium
     - The WAIT interrupt leaves before the status write it announces.
     - The interrupt is raised only after its own TLP has been accepted by
       the controller.
     - ``test_wait_irq_order``
   * - R10
     - Medium
     - Credit compare, find-first, size select and credit add in one cycle
       take about 2.7 ns.
     - Registered credit gates with room for two maximum TLPs, and charges in
       the cycle after the pick.
     - ``tx_arb_credit``, and the arbiter meets the clock in ``make synth``
   * - R11
     - Medium
     - A host read of a GPU register passes a coalesced doorbell written
       before it.
     - A read waits until its function's earlier doorbells have been
       forwarded and acknowledged.
     - ``test_doorbell_then_read``
   * - R12
     - Medium
     - A miss in the cycle its walk delivers parks after the wakeup and is
       never woken.
     - A miss joins a walk of its page, including one delivering in the same
       cycle.
     - ``tlb_unit_32``, ``tlb_unit_64`` and ``tlb_unit_128`` (misses from
       four cycles before to four after a delivery, with a cover point)

3 Second review
===============

The cases of the second reading are listed below. All six held for the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - No.
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - S1
     - High
     - The last completion of a one-block read marks the block received while
       its data still waits in a bank queue, and the drain returns the block's
       old contents with OKAY.
     - A block counts as received for the drain only after its bank write,
       and a retired tag's blocks are freed only after its queued writes have
       left.
     - ``cpl_buf_unit`` (the drain race scenario) and the buffer's checker
   * - S2
     - High
     - A head timeout frees a descriptor while its walk is outstanding, and
       the late walk result is written into the descriptor of another
       function's write.
     - The requester cancels the lookup and the parked miss before the
       descriptor can be reused.
     - ``test_head_timeout_walk``, ``tlb_unit_64`` (cancel in each stage)
   * - S3
     - High
     - A VF whose PASID table reads end in UR quarantines all 64 internal tags
       for 2T and stops every function's walks.
     - At most four internal tags per function, quarantined ones counted, and
       no quarantine for a tag whose terminating completion has arrived. The
       reservation of one tag for every other function is not built.
     - ``test_int_tag_cap``
   * - S4
     - High
     - A function at its write-line quota holds WREADY low, so every other
       function's write data waits up to T.
     - An AW is accepted only with the write lines of its whole burst
       reserved, and write-available follows the same condition.
     - ``test_wline_quota_isolation``
   * - S5
     - High
     - After ``rst_n`` alone every tag is free, so an old completion matches a
       new read on the same tag.
     - Every tag is quarantined for 17 ticks after each reset and the AXI
       address readies stay low meanwhile. The ticks use the timeout
       programmed after the reset rather than the longest programmable one.
     - ``test_reset_late_cpl``, ``ebl_regs`` (quarantine after the first
       reset)
   * - S6
     - Medium
     - A receiver that advertises credits for one maximum TLP never opens the
       two-TLP credit gate.
     - The gate opens when one TLP fits, and further picks of the class wait
       until that TLP has been charged.
     - ``tx_arb_credit`` (single-TLP credit phases)

4 Review of the revised plan
============================

The revision of the DMA read path, the translation supply and the window reads
was reviewed in the same way. The finding on the window reads is listed
below.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - No.
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R17
     - High
     - A VF's hung GPU unit never answers two window reads. Both are answered
       CA at the window timeout, but their slots stay busy, the VF's retries
       fill its queue, its next read blocks the in-order host queue and
       ``rx_np_ready`` falls for every function. Four such VFs hold all eight
       slots.
     - A window read uses one of its function's two AXI read IDs, so a held
       ID blocks only that function. A timed-out read is answered CA and frees
       its tracking slot, and its ID stays held until the late response,
       which is dropped. A function with both IDs held, or whose own queue is
       full, has its later window reads answered CA at once.
     - ``test_win_slow_vf``, ``test_win_timeout_late``, ``test_win_hung_vf``
       and the window-read checker
