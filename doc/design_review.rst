=====================================
Eboli-HIF Design Review Record
=====================================

1 Scope
=======

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. Their task was to break the plan with concrete
cases worked step by step. A second reading of the plan added six cases. Each
finding that held is recorded below with its failing case, its severity, the
fix in the design and the test or run that covers it. A test named here that
has not yet landed, or that is listed in doc/known_issues.rst, does not yet
cover its case.

2 First review
==============

The findings of the first review are listed below.

====  ========  ========================================================  ========================================================  ==================================
No.   Severity  Failing case                                              Fix                                                       Covered by
====  ========  ========================================================  ========================================================  ==================================
R1    High      A cold-page read of ID 3 waits on a walk while 32 hot      Function queues in acceptance order, translation out of   ``test_r1_cold_head`` (default
                reads of ID 3 reserve every block and wait behind it,      order, whole-burst reservation at the queue head, quotas  and 128 tags with 32 KB)
                so the old read gets SLVERR at its deadline.               of at least one maximum burst, an ID busy in another
                                                                           function waits at the port.
R2    High      INV(P) flips the one-bit epoch, INV(Q) flips it back,      Per-function epoch, an invalidation flips only when the   ``test_fence_inv_inv_wait``,
                WAIT sees the old epoch empty while a read translated      non-current count is zero, WAIT completes when it is      fence model, fence proof
                through P is still queued.                                 zero.
R3    Medium    A lost completion of VF1 holds its reads for T and a       Per-function epochs and counts, a ring that must wait     ``test_fence_independent``
                global fence makes VF2's WAIT wait too.                    is parked while the others are served.
R4    High      Two 64-byte completions of one tag in one beat read the    Dynamic tag state in flops with a two-lane merge and      cpl_buf unit test
                same received map and one update is lost.                  forwarding, static context written once.                  ``same_tag_pairs``
R5    High      A tag freed after FLR is reused and the late completion    Issue stamp per tag, quarantine until 17 ticks after      ``test_late_cpl_after_flr``
                of the old request fills the new read with OKAY.           issue, link partner bound of 2T after issue.
R6    High      A walk dropped by FLR frees its tag at once and the old    Internal tags from a 64-tag pool in the same tag          ``test_flr_walk_late_cpl``
                leaf-line completion is taken for the next walk.           manager, same pipeline and quarantine.
R7    High      A parked write, an interrupt, then a rejected write that   Writes retire only at the function's queue head, so the   ``test_msix_after_parked_write``
                retires at once lets the MSI-X message pass the parked     retired count advances in acceptance order.
                write's MWr.
R8    High      One VF's parked misses fill the miss buffer and stall      Per-function untranslated lists scheduled round robin,    ``test_miss_isolation``
                every function's lookups.                                  caps of four parked misses and two walks per function,
                                                                           retry instead of stall.
R9    Medium    The WAIT interrupt leaves before the status write it       The interrupt is raised only after its own TLP has been   ``test_wait_irq_order``
                announces.                                                 accepted by the controller.
R10   Medium    Credit compare, find-first, size select and credit add     Registered credit gates with room for two maximum TLPs,   tx_arb unit test, synthesis
                in one cycle take about 2.7 ns.                            charges in the cycle after the pick.                      timing
R11   Medium    A host read of a GPU register passes a coalesced           A read waits until its function's earlier doorbells have  ``test_doorbell_then_read``
                doorbell written before it.                                been forwarded and acknowledged.
R12   Medium    A miss in the cycle its walk delivers parks after the      A miss joins a walk of its page, including one            tlb unit test ``miss_at_delivery``
                wakeup and is never woken.                                 delivering in the same cycle.
====  ========  ========================================================  ========================================================  ==================================

3 Second review
===============

The cases of the second reading are listed below. All six held for the plan.

====  ========  ========================================================  ========================================================  ==================================
No.   Severity  Failing case                                              Fix                                                       Covered by
====  ========  ========================================================  ========================================================  ==================================
S1    High      The last completion of a one-block read marks the block    A block counts as received for the drain only after its   cpl_buf unit test
                received while its data still waits in a bank queue, and   bank write, and a retired tag's blocks are freed only     ``drain_before_write``
                the drain returns the block's old contents with OKAY.      after its queued writes have left.
S2    High      A head timeout frees a descriptor while its walk is        The requester cancels the lookup and the parked miss      ``test_head_timeout_walk``
                outstanding, and the late walk result is written into      before the descriptor can be reused.
                the descriptor of another function's write.
S3    High      A VF whose PASID table reads end in UR quarantines all     At most four internal tags per function, quarantined      ``test_int_tag_cap``
                64 internal tags for 2T and stops every function's         ones counted, and no quarantine for a tag whose
                walks.                                                     terminating completion has arrived.
S4    High      A function at its write-line quota holds WREADY low, so    An AW is accepted only with the write lines of its whole  ``test_wline_quota_isolation``
                every other function's write data waits up to T.           burst reserved, and write-available follows the same
                                                                           condition.
S5    High      After ``rst_n`` alone every tag is free, so an old         Every tag is quarantined for 17 ticks after reset and     ``test_reset_late_cpl``
                completion matches a new read on the same tag.             the AXI address readies stay low meanwhile.
S6    Medium    A receiver that advertises credits for one maximum TLP     The gate opens when one TLP fits, and further picks of    tx_arb unit test
                never opens the two-TLP credit gate.                       the class wait until that TLP has been charged.           ``one_tlp_credit``
====  ========  ========================================================  ========================================================  ==================================
