=====================================
Eboli-HIF Design Review Record
=====================================

1 Scope
=======

The architecture was reviewed before design work, from the requirements and
its description alone. Concrete cases were worked through that description
step by step to break it, and a second reading added six cases. Every finding
that held is listed below with its failing case, its severity, the fix in the
design and the test or run that covers it. Tests are named as in the test
lists ``dv/tests/tests.txt`` and ``dv/tests/tests_full.txt``, proofs as jobs
of ``make formal``, and other runs by their make target. Their results are
given in the Eboli-HIF Verification Report, sections 3 to 9.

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
       ``make model``, proof ``ebl_fence``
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
     - Dynamic tag state in flops. The retire lane, lane 0 and lane 1 are
       merged per tag in one cycle, and the writes of the last two cycles are
       forwarded to the read stage. The static context is written once into
       1R1W RAMs.
     - ``cpl_buf_unit`` (same-tag pairs in one beat and back to back),
       ``perf_read_bw``
   * - R5
     - High
     - A tag freed after FLR is reused and the late completion of the old
       request fills the new read with OKAY.
     - Each tag is stamped at issue and, when retired early, stays
       quarantined until 17 quarantine ticks (at least 2T) after its issue.
       The link partner must return every completion within 2T of issue.
     - ``test_late_cpl_after_flr``
   * - R6
     - High
     - A walk dropped by FLR frees its tag at once and the old leaf-line
       completion is taken for the next walk.
     - Table and ring reads take internal tags from a pool in the same tag
       manager and pass the same completion pipeline and quarantine as DMA
       reads. The pool size is given with R16.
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
     - Per-function untranslated lists scheduled round robin, at most eight
       parked misses and four walks per function. A miss with no room goes
       back to its list and the lookup pipeline never stalls.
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
     - ``tx_arb_credit``, and ``make synth`` of ``ebl_tx_arb``, which meets
       the clock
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

The cases of the second reading are listed below. All six held against the
architecture.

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
     - At most eight internal tags per function, quarantined ones counted,
       no quarantine for a tag whose terminating completion has arrived, and
       one free tag kept for every function that holds none.
     - ``test_int_tag_cap``, ``test_itag_reserve``, ``itags_unit``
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

4 Review of the revised architecture
====================================

The revision of the DMA read path, the translation supply and the window reads
was reviewed in the same way. The findings and their fixes are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - No.
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R13
     - High
     - Line L of f is used at epoch 0 and the install of page p+5 waits
       behind demand installs. INV_RANGE(p+5) flips the epoch to 1, the
       request drains, a second invalidation flips it back to 0, and the
       queued install then matches the epoch and writes the stale PTE. WAIT
       completes and a later DMA uses the freed frame. An install checked in
       the flip cycle itself fails the same way.
     - An invalidation of f drops every queued neighbour install of f in the
       cycle it clears the caches, and holds back an install of f in that
       cycle. The TLB drops a neighbour install that meets an invalidation
       of its function in its delivery or install cycle.
     - ``test_r13_neighbour_two_flips``, ``xlate_unit`` (two invalidations
       of f while the install of the invalidated page is queued, the walker
       checker's drop assertions), proof ``ebl_xfence_tlb`` (the walker's
       drop in the invalidation cycle is assumed)
   * - R14
     - High
     - Four routine INV_PASID commands land on the two walks in flight of a
       function. Each stale tag is quarantined for 2T and counts against the
       function's cap, so it can start no walk, prefetch or ring read for 2T,
       and every miss of the function ends in SLVERR with no error present.
     - A stale walk keeps its tag until the terminating completion arrives,
       discards the line and frees the tag without quarantine. Only a
       timeout, a bad completion, FLR, link down and ``rst_n`` quarantine.
       Tags quarantined by FLR count against the function's own cap and leave
       quarantine within 17 ticks of ``flr_done``.
     - ``test_r14_stale_walk_tags``, ``cpl_buf_unit`` (drops followed by a
       completion, a timeout or a bad completion),
       ``test_itag_flr_in_grant_window``, ``test_itag_pool_vf63``
   * - R15
     - High
     - Short buffers read sequentially each start a stream that prefetches
       past their end. Nothing uses or invalidates those lines, and after
       eight such buffers all leaf lines are dead. No function can prefetch,
       and a demand line has nowhere to land.
     - Prefetched lines are replaceable, the oldest used line first and then
       the oldest unused one. A function holds at most 16 of the 32 lines,
       and a demand line always finds a victim.
     - ``test_r15_dead_prefetch_lines``, ``xlate_unit`` (twelve short
       buffers of one function, then another function's stream prefetched on
       14 of its 16 lines, the victim and cap assertions)
   * - R16
     - High
     - With 64 functions and 64 internal tags, and one tag kept for each
       function that holds none, a function holding one tag can never take a
       second, so a translation stream with one tag reaches about 31% of its
       target.
     - The pool holds the larger of 64 and twice the number of functions,
       rounded up to a power of two (128 at 63 VFs), with eight tags per
       function and seven for prefetches.
     - ``test_r16_pool_vf63`` (TLB-miss stream at 63 VFs),
       ``test_itag_pool_vf63``, ``itags_unit``, ``test_itag_reserve``, cover
       group ``cg_int_pool`` of ``make coverage`` (pool limits)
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

5 Faults found while building the revision
==========================================

Three faults of the revised architecture were found by the measured targets
and the top-level fairness test while the revision was built. They are listed
below with the fix now in the design.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - No.
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - B1
     - High
     - One function streams cold 4 KB reads with all 256 descriptors. A
       lookup that finds the miss buffer full goes back to the tail of its
       function's untranslated list, behind up to 255 younger lookups whose
       misses take the function's miss and walk capacity for pages far ahead.
       The queue head waits thousands of cycles and the reads behind it end
       in SLVERR at the timeout.
     - A retried lookup goes back to the front of its function's list, so
       the oldest reads are translated first.
     - ``perf_miss_stream``, ``test_r15_dead_prefetch_lines``,
       ``test_r16_pool_vf63``
   * - B2
     - Medium
     - Two walks per function serialize scattered cold misses. After a
       function reset, 48 misses 2 MB apart needed about 2,700 cycles per
       walk slot at 100 to 300 cycles of latency.
     - A function may hold four walks and eight parked misses, and a miss
       joins a walk of any page of the same leaf line.
     - ``test_cold_scatter``, ``xlate_scatter``
   * - B3
     - Medium
     - Weights 1, 2 and 4 with DMA reads and writes mixed. While the weight-4
       function waits for posted credits, the reads of the others go ahead,
       the deficits refill and the weight-4 function keeps 70% of its share.
     - A function has work while any of its sources is ready, whatever the
       credit gates. Functions out of credit are served only when no
       function in credit has work. Each pick is charged its reservation in
       the next cycle and refunded what the TLP did not use.
     - ``test_fairness_weights``, ``tx_arb_credit``

6 Faults found in the delivered design
======================================

The faults below were found by the long random runs, by a reading of the
delivered design, by synthesis, by the error-injection target, by a
link-down test and by tests that stopped under Verilator only. Each is listed with the case that shows
it, the fix now in the design or the testbench, and the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - No.
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - C1
     - High
     - MSI-X, MRd and MWr TLPs wait for ``tx_ready`` when the link goes
       down, and the limits loaded at link up are smaller. The packer starts
       them while ``link_up`` is low, they are judged against the new
       limits, and a DMA write whose memory write was never sent could be
       answered OKAY. A granted internal read that is never sent keeps its
       tag listed for ever.
     - No TLP starts while ``link_up`` is low, and a started TLP is
       finished. A TLP granted before the link down and not started is
       dropped and reported to its source. A DMA write that lost a memory
       write is answered SLVERR, and a dropped internal read leaves the
       list and has its tag retired through quarantine.
     - ``test_link_held_ready``, ``test_link_held_credits``,
       ``test_link_new_credits``, ``test_link_first_cycle``,
       ``tx_arb_credit``, proof ``ebl_tags``
   * - C2
     - High
     - A read is issued with CPL_TIMEOUT at 0x10000 and retired by a
       function reset, then 0x400 is written. The tag is issued again
       about 2,200 cycles later, and a late completion within 2T of the
       first issue writes another request's buffer.
     - Quarantine runs on a tick of its own, whose period follows a raised
       timeout at once and a lowered one only 17 of its ticks after the
       last write. Tag issue is stamped with that tick. The reset
       quarantine, during which no read is issued, runs on the value
       written during it.
     - ``test_quarantine_low_timeout``, ``dma_quar_lowered``, proof
       ``ebl_tags``
   * - C3
     - High
     - A GPU unit never answers a window write of function A while a window
       read of A is queued. The read holds the head of the shared posted
       queue, and the doorbells and window writes of every function stop.
     - A window read waits only for the earlier writes and doorbells of its
       own function. Writes without a B response for 8 to 9 ticks of
       WIN_TIMEOUT/8 are given up with a WIN_WR_TIMEOUT event, and the reads
       behind them are answered CA.
     - ``test_win_write_hung``
   * - C4
     - Medium
     - WIN_TIMEOUT is lowered to 0x1000 and a window write is then never
       answered. Its timeout waits out one period of the old value, 8,725
       cycles in all.
     - A write of WIN_TIMEOUT restarts its tick.
     - ``test_win_write_hung``
   * - C5
     - Medium
     - One function is at its internal-tag cap or held off by the pool
       reservation and keeps the ring-read selection. The ring reads of
       every other function wait until a pool tag is freed, up to 17 ticks.
     - The selection passes over a function that may not take a tag.
     - ``inval_unit`` (case ``test_held_off_func``),
       ``test_ring_beside_itags``, ``test_ring_beside_reserve``
   * - C6
     - Low
     - ``test_walk_grant_window`` stops under Verilator because a table read
       leaves 13 cycles after the DMA request behind it was answered SLVERR.
       The case took that answer as the table read's deadline, which falls up
       to a tick later, and returned the credit while the read was still
       valid. The read left within its own deadline. No design fault.
     - The case waits for the tag itself to fall due, and one try is placed
       6 cycles before a tick so that this order is always exercised.
     - ``test_walk_grant_window``
   * - C7
     - Low
     - ``a_wr_pick_idle`` fires once under Verilator in ``ebl_resets``. The
       descriptor queue judges the write engine idle in the cycle it takes a
       head, and another function's faulting pick in that cycle can raise the
       fault queue to two, so the pick finds it at its limit. The queue holds
       four and cannot overflow. No design fault.
     - The assertion checks idle in the cycle the head was taken, a new
       assertion checks room in the fault queue, and the write fence proof
       assumes the same.
     - ``test_link_wr_pick``, ``ebl_resets``, proof ``ebl_xfence_wr``
   * - C8
     - Low
     - The error-injection case issued the reads of all four functions from
       one loop under one limit of open reads, so the function slowed by its
       own errors held back the issue of the others in the testbench, and
       every function's figure followed it. No design fault.
     - One read engine per function, rates over the window in which every
       function runs, and a CI size with T = 16,384 cycles so that
       timeouts land within the measured pass.
     - ``perf_err_inject``, and ``perf_err_inject_full`` of
       ``make perf-full``
   * - C9
     - Medium
     - The whole block misses the clock by 68 ps in synthesis. After a read
       grant the descriptor store follows two links of the function's queue,
       to the descriptor behind the pick and then to its translated flag,
       and its round robins take their requests through the queue counts
       and an OR of every function's urgent reads.
     - The descriptor behind the next read pick and the one behind every
       queue head are held in flops, and the urgent and non-empty flags of
       the queues are registered a cycle ahead. A grant is followed by one
       link, and the picks are unchanged cycle for cycle.
     - ``dma_urgent_hit``, ``dma_rd_rate``, ``ebl_dma_basic``,
       ``perf_read_bw``, ``test_fairness_bad_vf``, proof
       ``ebl_xfence_desc``, and ``make synth``, in which no path of the
       descriptor store fails. The whole block then missed the clock by
       15 ps on another path (C13).
   * - C10
     - Low
     - ``dma_quar_lowered`` reaches its watchdog under Verilator only. The
       testbench set ``arvalid`` and cleared it from two places of one task,
       and when a read was offered in the edge that took the previous one,
       Verilator applied the clear last. No design fault.
     - ``arvalid`` has one driver, from counts of reads offered and taken.
     - ``dma_quar_lowered``, in ``make test`` and under Verilator in
       ``make coverage``
   * - C11
     - Low
     - ``test_fairness_weights`` falls short of its 95% share check under
       Verilator and at simulator seed 2. The testbench's DMA master stops
       picking behind a function at its write-line quota that has two
       requests on one ID, so the heaviest function has no TLP ready for
       about 900 cycles of the window and is not saturating. The arbiter
       meets the bound of the Eboli-HIF Host Interface Specification,
       section 7.4, for the functions that stay ready. No design fault.
     - The master now takes the first request whose function can take it.
       Every function then saturates and the shares match the weights, but
       three writes of the weight-512 function passed their deadline,
       because its reads took 89% of its share (C12). A function now
       accepts nothing while its unsent backlog is at 16 KB or one of its
       memory reads or writes has waited at the link for two deadline
       ticks, and the specification gives the least completion timeout at
       which a saturating function meets its deadlines (Eboli-HIF Host
       Interface Specification, sections 7.1 and 7.4, and Eboli-HIF
       Microarchitecture, section 3.13).
     - ``test_fairness_weights``, with every share at least 95% of its
       weight and no SLVERR, in ``make test`` and under Verilator in
       ``make coverage``, and ``test_fairness_min_timeout`` at the least
       completion timeout of the bound
   * - C12
     - Low
     - With the corrected master of C11, a write reaches its deadline after
       its first memory write was granted. The write engine counts a memory
       write as sent when its first beat is accepted by the controller and
       then answers SLVERR (cycle 57,702 at seed 1). The reference model
       takes a memory write at its last beat (cycle 57,707) and finds it
       owned by no live write. The specification did not say what such a
       write leaves in memory.
     - The specification now states that a write cut off by its deadline
       sends the memory writes it has started whole and drops the rest, so
       part of it can reach memory (Eboli-HIF Host Interface Specification,
       section 11). The write of this case was held by the reads of its own
       function, which took its share of the link (C11). With the backlog
       rules of C11 no write of a saturating function reaches its deadline
       when T meets the bound of section 7.4, so without faults a write is
       cut off only below that bound or when the link or the host stops.
       The model still takes a memory write at its last beat.
     - ``test_fairness_weights`` and ``test_fairness_min_timeout`` for the
       load of this case. No directed test cuts a write off between the
       first and last beat of a memory write
   * - C13
     - Medium
     - With the descriptor store path of C9 fixed, the whole block misses
       the clock by 15 ps in synthesis on a path from a quiesce flag of the
       function manager through the transmit arbiter's grant into the read
       issue lists of the DMA requester. The grant pops a function's issue
       list and reads its next link from the link RAM in the same cycle,
       49 cells deep. Each unit meets the clock alone.
     - The first three entries of each issue list are held in flops, and a
       grant or flush only shifts them. The link behind the new third entry
       is read in the cycle after the pop from flops and lands in the slot
       its entry has reached, with the RAM output as the next address when
       the function is popped again. The info RAM is addressed from the
       grant function and enabled by any ready list, so the grant strobe
       does not reach it either. The lists give the same requests cycle for
       cycle. Every top is synthesized at the default effort, and the whole
       block meets the clock by 42 ps, with no path of the issue lists among
       its three worst (Eboli-HIF Synthesis Notes, section 5).
     - ``dma_rd_rate``, ``perf_read_bw``, ``ebl_dma_basic``,
       ``dma_urgent_hit``, ``test_fairness_bad_vf`` and ``ebl_random_s1``,
       with the assertions of ``ebl_dma_rd_issue_chk`` on every flop entry,
       stale mark and link read, and ``make synth``. ``dma_rd_deep`` pops
       one function in consecutive cycles from lists of four or more reads
       (344 such pops), with stale and flushed reads among them, and so
       reaches the link read from the RAM output.
   * - C14
     - Medium
     - Function 2 has two table reads in flight at each of four link downs
       about 3,300 cycles apart. The design quarantines the tags of a link
       down and R14 counts quarantined tags against the function's cap, so
       all eight of its tags are in quarantine when the link comes up. Its
       walks wait for the first tag to leave quarantine, and four of its DMA
       reads are answered SLVERR at their deadline.
     - A tag retired by a function reset or a dropped read while
       ``link_up`` is low, or during the reset that a link down starts,
       leaves its function's cap at its retire. It stays held for the pool
       reservation until its quarantine ends. No function controls the link,
       so this gives a VF no way to drain the pool. FLR and timeouts still
       count against the function's own cap, as in R14.
     - ``test_link_wr_pick`` on seeds 1 to 12, ``itags_unit`` (eight tags
       off the cap), the count assertions of ``ebl_dma_tags_chk``, proof
       ``ebl_tags``
   * - C15
     - Medium
     - A function whose GPU unit stops answering its window writes keeps its
       non-posted requests in the shared store behind its oldest posted
       request until its first B response or the write timeout. With six
       or more of them stored, ``rx_np_ready`` stays low for every function,
       for up to 73,729 cycles at the reset value of WIN_TIMEOUT.
     - The oldest non-posted request of each function ages while it waits
       behind an earlier posted request of its function and six or more are
       stored. At 256 the function is marked held, and its oldest waiting
       request is answered CA, or UR, without being performed until a
       request of the function leaves the store in the usual way or the
       function resets (Eboli-HIF Host Interface Specification, sections 3.5
       and 9).
     - ``mmio_np_hold``, with the assertions of ``ebl_mmio_chk`` on the age,
       the mark and the answers, ``test_np_hold_limit`` and
       ``test_np_hold_limit_queue``
   * - C16
     - Medium
     - A VF writes one register of one unit back to back (ERR_STATUS or
       FLT_HEAD with 0, or the control word of its MSI-X vector 0 with 0).
       The target sends a unit its next request only after the answer to
       the last, and the error log, the ring unit and the MSI-X unit take
       several cycles an access, so one write leaves every three to five
       cycles. The VF's four posted entries stay full, ``rx_ready`` falls
       for every function, and two functions streaming DMA reads keep 59.0%
       to 78.7% of their read throughput, against 95%.
     - Every unit takes a write in each cycle in which no read of its own is
       unanswered and answers it in the next cycle from its address decode,
       and pipelines the write's effect (Eboli-HIF Unit Interfaces, section
       4). The target loads a unit's next DW as soon as its request register
       is taken, pairs the answers of writes with their DWs in one stage in
       the order taken, and picks the next write while the first DW of a
       64-bit write leaves, so writes go to one unit at one DW a cycle
       (Eboli-HIF Host Interface Specification, sections 3.5 and 12.1).
     - ``mmio_reg_rate``, ``test_register_write_flood_err``,
       ``test_register_write_flood_flt`` and
       ``test_register_write_flood_msix``, each also at 128 tags,
       ``test_register_write_flood``, and ``ebl_reg_bus_chk`` on every unit
       bus
   * - C17
     - Medium
     - With the changes of C14 to C16, the whole block misses the clock by
       25 ps in synthesis on a path from the walker's park entries into the
       state of the TLB's miss buffer. The walker counts each function's
       walks in its entry register, demand slots and park entries and gives
       the TLB a busy flag per function from that count in the same cycle,
       47 cells deep across the two units. Each unit meets the clock alone.
     - The busy flags are registered. A flag is set from the walks held in
       the last cycle and the walk taken in it, so it is set no later than
       the walks reach the cap and clears at most one cycle late. The walks
       of a function never exceed the cap. The whole block then met the
       clock at the default effort (Eboli-HIF Synthesis Notes, section 4).
     - ``make synth``, ``a_walk_cap`` and ``a_walk_not_busy`` of
       ``ebl_walker_chk``, ``perf_miss_stream`` (94.4% of the baseline),
       ``test_walk_slots_own_cap``, ``ebl_xlate`` and ``xlate_unit``
   * - C18
     - Medium
     - The whole block misses the clock by 4 ps in synthesis on a path from
       a completion's requester ID to the ``malformed`` flag of the receive
       parser's route stage, 50 cells deep. The requester ID is looked up
       over every function with a priority chain, and the MPS code found
       then sets the limit of a shift and compare of the length. The
       receive parser meets the clock alone.
     - The lookup masks each match with an OR of the lower ones and selects
       the function number and MPS code with an AND-OR, so the lowest
       matching function still wins. The header check compares the length
       with all six MPS sizes at once, and the code only selects the
       result. The cycle timing is unchanged. The whole block meets the
       clock by 6 ps and the receive parser by 151 ps at the default effort
       (Eboli-HIF Synthesis Notes, section 4).
     - ``make synth``, ``ebl_cpl_errors``, ``test_cpl_mps_requester`` and
       ``test_cpl_mps_requester_over``, each also at 128 tags,
       ``rx_parser_vectors``, ``ebl_malformed``, and ``ebl_smoke`` at 0 and
       63 VFs
   * - C19
     - Medium
     - A VF's command ring asks for an internal tag in the cycle of the VF's
       function reset request, and the tag is taken. The reset sweep reaches
       the VF in the next cycle and marks the tag for a reset retire. The
       grant is then withheld, and its cancel is ignored because the tag is
       no longer live, so the retire answers the ring unit, which never
       held the tag, and quarantines the tag. The walker's tag requests take
       the same path.
     - A withheld grant cancels its tag whenever the tag is taken and not
       yet retired, whatever marked it first. The cancel comes two cycles
       after the take, and a marked internal tag settles for three cycles
       before its retire can be picked, so the cancel's reason is always the
       one retired. Such a tag is answered to no unit and freed without
       quarantine. No other path can mark a tag between its take and its
       grant.
     - ``test_flr_ring_itag``, ``test_flr_walk_itag`` and
       ``test_link_walk_itag``, each also at 128 tags,
       ``test_itag_storm_*``, ``a_ungranted_cancel`` and the cancel
       assertions of ``ebl_dma_tags_chk``, proof ``ebl_tags``, mutant
       ``m038``
