=====================================
Eboli-HIF Verification Report
=====================================

1 Environment
=============

The block is verified in simulation against a transaction-level reference
model, with unit testbenches for the hardest units and top-level tests of the
whole block. Expected values come from the reference model or from models
written into each testbench from the Eboli-HIF Host Interface Specification
and the Eboli-HIF Unit Interfaces, never from the RTL. Every unit carries a
bound checker module with concurrent assertions on its handshakes, queues and
invariants, and every test runs with the checkers bound. A test passes when
the simulator exits without error and the testbench prints its pass line.

The top-level testbench (``dv/tb``) is module-based and consists of the
models below.

=========================  =================================================================
Model                      Function
=========================  =================================================================
Controller model           receive and transmit streams with two TLPs a beat in every
                           arrangement, credit limits with PCIe arithmetic and infinite
                           credits, function state, the function-reset handshake, error sink
Root-complex model         host memory, 0.5 to 3 us latency, 64-byte completion splitting,
                           reordering, error injection (drop, late, poison, UR, CA, wrong
                           byte count, lower address or length, duplicate, bad tag or ID)
AXI engine models          DMA reads and writes with random IDs, lengths, alignments,
                           functions and PASIDs, R and B backpressure, availability
MMIO slave and interrupts  GPU register slave with error injection, interrupt source
Driver model               registers, PASID and page tables, command and fault rings, MSI-X
Reference model            expected AXI responses and data, TLPs and their order, fault
                           records, error events, response deadlines
=========================  =================================================================

The unit testbenches are listed below.

======================  ======================================================================
Testbench               Contents
======================  ======================================================================
``dv/unit/lib``         FIFO, find-first, arbiter and both RAM wrappers, in flops and macros
``dv/unit/tx_arb``      credit gates at the limit, the one-TLP gate, packing, weights, the
                        link-sharing bound and the deficit range in every phase, and TLPs of
                        every source withdrawn at a BME fall with their credits given back
``dv/unit/tx_vectors``  every memory request form against the generated header vectors
``dv/unit/rx_parser``   every vector in both segment positions and across beats
``dv/unit/cpl_buf``     same-tag completions, every bad completion, random order, the
                        drain race, retire, R order per ID, internal completions, and a
                        host's copy of a completion that meets a new allocation of its tag
                        (a known issue)
``dv/unit/tlb``         hits, misses, misses around a walk delivery, replacement,
                        invalidation of every kind and size, cancel, miss cap
``dv/unit/walker``      TLB, context cache and walker on host tables: every level, size
                        and fault, prefetch with a bad entry, invalidation during walks,
                        a prefetch tag request at the prefetch cap alone withdrawn and
                        asked again, a demand request held there until its grant
``dv/unit/inval``       every command, line reuse, ring errors, fence cases, fault rings,
                        register writes at one a cycle with byte lanes and ring kicks
``dv/unit/err_log``     W1C writes of ERR_STATUS at one a cycle, a clear beside an event of
                        its code, reads right behind writes, answers of unknown offsets
``dv/unit/dma_rd``      DMA requester with TLB hits and a grant every cycle: one 512-byte
                        read request a cycle from one function, in address order
``dv/unit/msix``        MSI-X table, masks and pending bits at one write a cycle beside
                        message grants and function resets, in flops and register files
``dv/unit/mmio``        MMIO target with unit models: a function held behind unanswered
                        window writes, its mark, CA answers and the mark's clearing, each
                        register unit flooded with writes at one DW a cycle, and register
                        reads met 0 to 15 cycles later by another function's posted
                        errors, non-posted requests and doorbell writes
======================  ======================================================================

The header vectors in ``dv/tests/cases`` are generated by
``dv/scripts/gen_tlp_vectors.py`` with cocotbext-pcie's TLP class, and
``make vectors`` checks that the committed file matches the generator.

2 Runs
======

Every step below but ``make pnr`` was run on the RTL of this commit.
``.ci/run`` was run in a fresh clone with an empty home folder on commit
cc7ba05, on the eight-core machine with nothing else running, and
``make ci`` gave 245 passed, 0 failed in 2,972 s. ``make synth`` and
``make mutant-equiv`` ran on commit 3930e54, and ``make model``,
``make vectors``, ``make random-long`` and ``make perf-full`` on commit
a550582. The RTL of these commits is the same. The commits between them add
tests, a cover point and known coverage runs, and change the coverage build
and documents.

``make pnr`` ran on commit 594ca0d. The RTL of this commit differs from it
only in the checkers of the walker and the ring unit, which are bound
modules that synthesis does not read, so the layout was not run again.

=========================  =========  ======================================================
Command                    Commit     Result
=========================  =========  ======================================================
``make lint``              cc7ba05    6 of 6 builds clean under Verilator ``-Wall`` and
                                      slang, 163 s
``make elab``              cc7ba05    6 of 6 builds free of latches, loops and bad drivers,
                                      25 s
``make test``              cc7ba05    193 passed, 0 failed, ``perf_page_per_read`` and
                                      ``cpl_buf_unit_dup`` known, 2,299 s
``make formal``            cc7ba05    11 of 11 proofs pass, 206 s
``make mutants``           cc7ba05    24 of 24 checks pass: 24 rows killed, 5 proved equal
                                      and 2 waived as listed (section 5), 2,317 s
``make coverage``          cc7ba05    5 of 5 checks, 98.8% of lines, 96.7% of branches,
                                      52 of 52 points, 8 of 195 runs known (section 8),
                                      2,972 s
``make synth``             3930e54    13 of 13 tops meet the clock, the units at the
                                      default effort and the whole block at high effort
                                      by 1 ps (section 7), 1,255 s
``make mutant-equiv``      3930e54    5 of 5 equivalence proofs pass, two rows waived as
                                      listed, 198 s
``make random-long``       a550582    8 of 8 seeds pass, 48 to 98 s a seed, two at a
                                      time, 327 s (section 3)
``make perf-full``         a550582    3 of 3 cases meet their targets, the page-per-read
                                      stress case known (section 4), 291 s
``make vectors``           a550582    the header vectors match the committed file, 12 s
``make model``             a550582    both models pass, the cycle model in 25 s (section
                                      6), 40 s
``make pnr``               594ca0d    12 of 12 units pass every check, gate level passes,
                                      3,564 s (section 10)
=========================  =========  ======================================================

2.1 Disk
--------

Every step of ``make ci`` removes what no later step reads as soon as it
can. The tests of one source set share the simulator's compiled design in a
folder of ``build/sim-cache``, which is removed when the last test of the set
ends, and at most one set is cached for every two job slots. A coverage build
keeps only its linked binary once it has linked. The copy of the tree of a
killed mutant is removed when its result is printed. Logs, the coverage data
that the merge reads, the folder of a coverage build that failed and the copy
of a mutant that was not killed are kept. The test, coverage and mutant steps
end on a full disk with a ``FAIL`` line that gives the free space, and the
other steps fail their check.

The following table gives the disk of each kind of folder, measured by
running each step on a few of its tests on commit 076ca97.

==========================================  ==============  ===========================
Folder                                      While in use    After
==========================================  ==============  ===========================
simulator cache of one source set           0.3 to 0.6 GB   removed after its last test
coverage build of the default build         670 MB          38 MB, the binary
copy of the tree for one mutant             3.5 MB          removed when killed
one formal proof, prove and cover tasks     2 to 10 MB      kept
==========================================  ==============  ===========================

On eight job slots the cache thus holds at most four sets and coverage
builds at most four binaries at once. At its end ``make ci`` prints the peak
that the folders of each step reached under ``build/``, the time of that
peak, what each step leaves and the least free space on the disk, sampled
every 5 s.

3 Tests
=======

Every test in ``dv/tests/tests.txt`` runs in ``make test`` on a fixed seed
with the checkers bound. The top-level tests are listed below. The tests that
fail are marked as known issues in the list and described in the Eboli-HIF
Known Issues.

==================================  ==================================================================
Test                                What it shows
==================================  ==================================================================
``ebl_smoke``                       register access from the PF and a VF, UR for unmapped offsets,
                                    also at 0 and 63 VFs
``ebl_regs``                        reset values, read-back, byte enables, W1C, VF isolation, the
                                    reset quarantine with the link down, function resets
``ebl_mmio_msix``                   GPU window, CA on AXI errors, doorbell coalescing, MSI-X masking,
                                    pending and unmask
``ebl_malformed``                   every malformed TLP kind dropped and logged, messages
``ebl_dma_basic``                   DMA reads and writes through translation, every length and
                                    alignment, all 256 IDs, MRRS and MPS of 128 to 512 bytes
``ebl_xlate``                       walks at every level and size, context hit and miss, every fault
                                    with its record, each invalidation kind with WAIT
``ebl_cpl_errors``                  every bad completion kind, UR after part of a split read,
                                    completion timeout, late completions, also at 128 tags
``ebl_corners``                     the corner cases of the requirements, also at 32 and 128 TLB
                                    entries
``ebl_resets``                      function reset, link down and ``rst_n`` in mid-traffic, an access
                                    in the first cycle after each
``perf_*`` (4 cases)                the measured targets at CI size (section 4)
``test_r13_*`` to ``test_r16_*``    the second review round of the read path and the translation
                                    supply, the TLB-miss stream at 63 VFs
``test_cold_scatter``               48 cold misses 2 MB apart after a function reset
``test_*`` (13 review cases)        the cases of the Eboli-HIF Design Review Record
``test_rx_error_flood``             malformed TLPs in nine receive segments of ten for 10,000 cycles
                                    beside good reads of three functions
``test_table_read_timeout``         a table read held past the completion timeout by non-posted
                                    credits at zero
``ebl_fence_stale``                 a DMA read held on its issue list past its deadline by
                                    non-posted credits at zero, with an INV and WAIT behind it
``test_cex_flip_lookup``            INV, INV and WAIT of a cached page landing from four cycles
                                    before to five cycles after a held read's compare cycle
``test_cex_clear_at_delivery``      INV and WAIT landing from two cycles before to four cycles after
                                    the delivery of a walk that returns the old entry
``test_cex_status_behind_read``     INV, INV and WAIT while a translated read's completion is held
                                    by the host for 48 to 3,500 cycles
``test_cex_status_after_write``     INV and WAIT rung across a DMA write whose memory writes leave
                                    one at a time behind posted credits
``test_ring_read_stall``            a command-line read held past its deadline by non-posted credits
                                    at zero, the ring stopped with a read error, never sent on its
                                    tag, then INV_RANGE and WAIT completed after the error is cleared
``test_walk_read_stall``            two walks whose table reads are held past their deadline by
                                    non-posted credits at zero, both faulted, neither read sent after
                                    the credits return
``test_ring_grant_window``          one non-posted credit returned 23 down to 0 cycles after the
                                    deadline of a waiting command-line read, the read never sent on
                                    its tag
``test_walk_grant_window``          the same sweep for the table read of a walk
``test_fairness_weights``           link shares of three VFs with DRR weights 1, 2 and 4
``test_fairness_bad_vf``            two VFs beside one that floods doorbells, faults on every page
                                    or is reset over and over
``test_win_slow_vf``                a window read answered after 20,000 cycles beside another VF's
                                    window reads
``test_win_timeout_late``           CA at the window timeout, CA at once with both IDs held, late
                                    answers dropped
``test_win_hung_vf``                a VF whose window never answers keeps retrying beside the PF
                                    and another VF
``test_drain_bound``                the buffer full of ready bursts and a timed-out burst behind
                                    them, also at 128 tags and 32 KB
``ebl_random_s1`` to ``_s4``        the constrained-random test on four fixed seeds
``test_small_weight_deadline``      a VF of DRR weight 64 with 512-byte writes behind posted credits
                                    for one maximum TLP, beside two VFs of weight 4,096
``closure_*`` (8 host cases)        host requests refused, dropped or answered in part, MSI-X
                                    table access and lost events
``closure_*`` (8 link cases)        two-TLP transmit beats, completion status per lane, faults,
                                    resets in mid-traffic and the internal tag pool run empty
``closure_fault_bme_record``        a walk that meets BME clear while its read is queued behind reads
                                    held by the block quota, answered SLVERR with a BME fault record
                                    and its interrupt once BME is set again, another VF unaffected
``test_link_held_ready``            a link down while a DMA read and write, an MSI-X message, a fault
                                    record, a table read and a ring read are held by ``tx_ready``
``test_link_held_credits``          the same with the TLPs held by the credit limits
``test_link_new_credits``           a link down that loads smaller credit limits while TLPs are ready
``test_link_first_cycle``           a DMA read, a DMA write and a host read in the first cycle after
                                    the link comes up
``test_link_wr_pick``               a burst of DMA writes that fault on the PASID range in the first
                                    cycles after link up, beside other traffic
``test_quarantine_low_timeout``     a function reset in mid-traffic, CPL_TIMEOUT lowered after it,
                                    and a late completion between the new and the old bound
``test_win_write_hung``             a window write that is never answered while a read of its
                                    function is queued, beside another function's MMIO
``test_ring_beside_itags``          another function's command ring read while one function holds
                                    every internal tag it may
``test_ring_beside_reserve``        the same while the pool is held down to its reservation
``test_bme_fall_granted``           BME falling 4 to 160 cycles after a 30-beat write, and at the
                                    first offer of each source's TLP, no TLP started two cycles
                                    after the fall, also at 128 tags
``test_ring_tag_reset_answer``      every VF reset 0 to 300 cycles after a WAIT whose command-line
                                    read is never answered, also at 128 tags
``test_walk_slots_tag_wait``        the PF's WAIT and walk while VFs hold all other internal tags in
                                    quarantine and eight walks wait for a tag, also at 128 tags
``test_walk_slots_own_cap``         the same for a function beside two VFs at their own cap, also
                                    at 128 tags
``test_link_itags``                 five link downs within one quarantine, each with a VF's table
                                    reads in flight, then walks of that VF and two other functions
                                    answered OKAY within their deadline, also at 128 tags
``test_flr_itags``                  function resets of a VF with table reads in flight until eight
                                    tags are quarantined, its walks held for the quarantine and
                                    the other functions served, also at 128 tags
``test_flr_link_itags``             the same with a link down after the resets, which leaves their
                                    tags counted, also at 128 tags
``test_mixed_itags``                two function resets of a VF and then a link down, each with
                                    table reads in flight, and its walks after link up held to the
                                    two tags that the resets leave below its cap, also at 128 tags
``test_cpl_mps_requester``          a completion checked against the MPS of its requester ID, not of
                                    ``rx_func``, both ways (``_over``), also at 128 tags
``test_posted_hold_other_func``     a VF with 16 window writes unanswered and a 17th waiting, with
                                    64 doorbells of another function behind it, also at 128 tags
``test_register_write_flood``       two functions streaming reads while a VF keeps eight writes of
                                    its own registers waiting at the controller, also at 128 tags
``test_register_write_flood_err``   the same with writes of ERR_STATUS alone, and ``_flt`` and
                                    ``_msix`` with FLT_HEAD or the control word of MSI-X vector 0
                                    alone, also at 128 tags
``test_read_after_doorbell``        doorbells, window reads and window writes of four functions
                                    with random AW and W acceptance and B delays, also at 128 tags
``test_flr_held_requests``          a function reset while the function's ring writes wait behind a
                                    full posted queue, also at 128 tags
``test_doorbell_hold_other_func``   doorbells of a function forwarded with their last values while
                                    a VF with 16 writes unanswered has its own forwards waiting,
                                    also at 128 tags
``test_np_hold_other_func``         window and register reads of a function answered while a VF
                                    with 16 writes unanswered has a 17th and a read behind it, also
                                    at 128 tags
``test_np_hold_limit``              eleven window and register reads and an I/O read of a VF behind
                                    its 17th window write while another function reads its own window
                                    and registers back to back, and without the 17th write
                                    (``_queue``), also at 128 tags
``test_register_stream``            writes of every unit's registers of the PF and two VFs back to
                                    back at the controller's full rate, read back against the
                                    register map, byte enables, W1C with events between the writes,
                                    the MSI-X table beside pending vectors and messages, a ring set
                                    up by one stream, reads right behind writes, a function reset in
                                    mid-stream and the write rate to one register, also at 128 tags
``test_err_reg_race_*`` (7 cases)   a VF's posted request that only logs an error (a write across
                                    its 8-byte word, to an unmapped offset, poisoned, a partial
                                    doorbell, a window write behind given-up writes, an unsupported
                                    message) sent from 8 cycles before to 24 after another VF's
                                    register, unmapped, over-size or window read, and 60 random
                                    batches of such requests beside reads of four VFs, each also
                                    at 128 tags
``test_reg_err_mix_*`` (4 seeds)    register, MSI-X, doorbell and window traffic of the PF and three
                                    to five VFs at random gaps, mixed with posted requests that only
                                    log an error and reads answered UR or CA, one seed at 128 tags
``test_flr_ring_itag``              a VF's function reset requested 3 to NF + 10 cycles after its
                                    CMD_TAIL write, with BME falling from two cycles before to two
                                    after, at every phase of the cycle count modulo NF, 1,353
                                    resets with ``tx_ready`` high in 2% of cycles, each followed by
                                    a WAIT that must complete, also at 128 tags
``test_flr_walk_itag``              a VF's function reset, with or without a BME fall, requested
                                    at 41 offsets after a DMA request that walks, and at every
                                    phase of the cycle count modulo NF near the walker's tag
                                    request, each request answered SLVERR once, also at 128 tags
``test_link_walk_itag``             the same with a link down in place of the reset, also at 128
                                    tags
``test_itag_storm_*`` (5 seeds)     the PF and five VFs running rings and walking reads at once
                                    while BME falls, function resets and link downs land within a
                                    few cycles of each other, with every answer checked against the
                                    model and the internal pool whole at the end, two seeds at 128
                                    tags
``test_pf_cap_ring_s1``             the PF and a VF each streaming one beat a page through three
                                    PASIDs of 4 KB pages with eight reads open in each stream,
                                    while each ring keeps one WAIT in flight, for 60,000 cycles
                                    with every read's data, every WAIT status and the idle end
                                    state checked, also at 128 tags. Six streams share the
                                    walker's four stream entries, so at seed 1 only the VF is held
                                    at its prefetch cap with command-line reads open
``test_pf_cap_inval``               the PF and a VF each streaming one beat a page through two
                                    PASIDs at their prefetch cap, while software keeps two WAITs on
                                    each ring and adds invalidations of ranges, PASIDs or the
                                    function every 10,000 to 16,000 cycles, some after moving pages
                                    ahead of a stream to new frames, with every read checked
                                    against the mapping it was sent under and a command-line read
                                    required of each function with six table or ring reads open,
                                    also at 128 tags and at 63 VFs
==================================  ==================================================================

The link-down cases require every AXI request to be answered exactly once,
SLVERR for a write that lost a memory write and never OKAY, no TLP start
offered while ``link_up`` is low, the credits of TLPs sent after link up
judged against the new limits, and traffic served again afterwards. The
quarantine case requires the late completion to be dropped and logged as
unexpected, and no other request's data or response to change. The window
case requires the other function's doorbells, window writes and window reads
to complete within half as much again plus 50 cycles of their latency with
the first function idle, and the held function's read to be answered CA
with a WIN_WR_TIMEOUT event between WIN_TIMEOUT and 9/8 of it plus one usual
read time. The ring cases require the other function's WAIT to complete
within the same bound of its latency alone.

The host isolation cases stream 512-byte reads, 24 open per function, with
a 1.5 us round trip and completions at the link rate. Each streaming
function must keep 95% of the throughput it has with the other function
idle, measured over 9,000 cycles, and in the posted-hold case each of its
reads must end OKAY within half as much again plus 50 cycles of its latency
alone. The doorbell case takes AW and W in 60% of cycles, answers B after 1
to 100 cycles, and requires the AR of every window read to follow the B of
a forward carrying the last value written before the read to each doorbell
of its function, or a later value, and the B of its function's last window
write before it. The reset case requires the function's ring and fault
registers to read their reset values after ``flr_done`` and no command-line
read or WAIT status write of the dropped ring to be sent.

The non-posted hold cases keep two window reads and two register reads of
the other function open, with a window write ahead of every fourth window
read and two ERR_STATUS writes ahead of every fourth register read, each
read returning its data, and hold the VF twice, so the second hold finds the
VF's mark of the first cleared. The other function must keep 95% of its
completions a cycle, measured over 9,000 cycles from the VF's first held
read. Each run of ``rx_np_ready`` low may last 256 cycles plus two for each
request of the VF stored in it and two for each completion of the other
function sent in it. Every read of the VF must be answered exactly once,
with CA logged as CA_SENT (or counted in ERR_LOST) or with its data after
the B of the write ahead of it, and the I/O read with UR and UR_REQUEST. A
CA that a full own queue of window reads does not explain must come at least
256 cycles after the read was sent, and a register read must never be
answered CA after the GPU unit answers again. After each hold the VF's 17
window registers must read back their written values, 16 of them in
``_queue``.

The register stream case lets the controller model start a TLP in every
receive segment. A read must return the state after the writes of its
function ahead of it, or after a later write of the same register, because
a posted write may pass a read. Every WAIT of a ring set up by one stream
must write its status exactly once. After ``flr_done`` every register of the
reset function must read its reset value, and those of the other functions
and the PF globals their last written values. 256 writes of one register by
one function must be taken within 264 cycles of the first, and within 520
beside MSI-X messages when they go to the MSI-X table.

The cases of posted errors beside register reads require every event to be
sent on ``err_*`` or counted in ERR_LOST of its function, ERR_STATUS of both
functions to hold exactly the codes expected, each read's completion to carry
its status, header and data, and no dropped write to reach the GPU. Each
distance is tried with the controller always ready and with its usual stalls.
The mixed traffic runs hold ``err_ready`` low for 1,000 cycles in about one
round in five so that ERR_LOST is set, and end each round by reading
ERR_STATUS, ERR_FIRST and ERR_LOST of every function against the model.

The error-path cases check the following. In the flood every read returns
its data, every MALFORMED event of a function carries the header of one of
its TLPs in the order they were sent, ERR_STATUS and ERR_LOST are set for
both flooding functions and clear for the third, ERR_FIRST and ERR_HDR0 to
ERR_HDR3 hold the first TLP, and ``rx_ready`` never falls. In the table-read
case the walk of a cold page cannot send its read, and a second request that
joins the walk four ticks later must be answered SLVERR with a READ_ERR fault
record within six ticks of its acceptance plus the drain bound. The held read
must never be sent once credits return, and the function must translate
again. In ``ebl_fence_stale`` a read of a page in the TLB waits on the issue
list while non-posted credits are held at zero, and an INV of its page and a
WAIT are rung two ticks after its acceptance, with the page moved. The read
must be answered SLVERR, no memory read into the old page may leave after the
credits were held, and the WAIT must complete once credits return.

The ``test_cex_*`` cases turn the counterexamples of the protocol models
into top-level runs (Eboli-HIF Protocol Models, section 7). They cannot see
the compare or delivery cycle inside the block, so each first finds, from
the cycles at which TLPs cross the ports, the smallest delay at which a read
still uses the old frame, and then runs once for every offset around it. A
status write must leave after the last completion of every read that used
the old frame and after the last memory write of the DMA write, with RO and
IDO clear, and no TLP may use the old frame after it. The root-complex model
does not reorder posted writes, so the write case checks from the transmit
log that PCIe ordering lets the status write pass none of them.

The window cases compare each function's longest window read beside the
misbehaving one with its longest read alone, and allow half as much again
plus 50 cycles. A timed-out read must be answered CA between 7/8 of
WIN_TIMEOUT and WIN_TIMEOUT plus one usual read time after it was sent, with
a CA_SENT event, and its late answer must reach the host neither as a
completion nor as an event. The drain case fills the whole buffer with
4 KB bursts of other IDs while R is held, loses one completion of the first
burst, opens R at that burst's latest timeout and then takes every beat. No
burst may be answered later than the timeout plus the specification's drain
bound after its acceptance.

The closure cases aim at the cover points and the branches of the MMIO
target, MSI-X, receive parser and error logger that the other tests leave
out. Their expected results come from the specification's memory map, error
table and completion rules. The host cases are ``closure_mmio_unmapped``
(holes in every register range, other BARs, BAR2 past the doorbells and
functions above ``NUM_VFS`` logged against function 0),
``closure_mmio_sizes`` (over-size reads answered CA and writes dropped with
CA_SENT, poisoned writes to each region, a poisoned read served, a write
with no byte enabled), ``closure_mmio_doorbells`` (reads as zero, partial
byte enables and doorbell 16 dropped as UNMAPPED_WR, a two-DW write either
forwarded as both doorbells or dropped with an event),
``closure_mmio_window`` (DECERR on a read and a write, WIN_TIMEOUT written a
byte at a time and below its minimum, five reads while both IDs hang, each
answered CA), ``closure_mmio_flr`` (reads answered UR and writes dropped
while the function resets), ``closure_rx_types`` (locked read, I/O and
configuration requests and AtomicOps answered UR with byte count 4, illegal
AtomicOp sizes and a 4-DW AtomicOp below 4 GB malformed, messages with and
without data, a locked completion logged once), ``closure_msix`` (each
table DW through one- and two-DW accesses, the second pending-bit DW, two
vectors held by bus master enable and two raised behind DMA writes) and
``closure_err_lost`` (ERR_LOST set with the event port stalled and cleared
only by byte 0). The link cases are ``closure_tx_pairs`` (writes of one,
three and five segments beside reads and register reads, with every
two-TLP transmit arrangement required), ``closure_cpl_lanes`` (UR, CA and
CRS completions with every TLP started in segment 0, then in segment 1, and
completions of up to four segments started in segment 1),
``closure_fault_pasid_rsvd``, ``closure_fault_bme``, ``closure_reset_flr_pf``,
``closure_reset_link`` and ``closure_reset_block`` (each reset issued in a
cycle in which a TLP beat moved, then every function must translate again)
and ``closure_pool_empty`` (all functions but one pile quarantined internal
tags until none is free, and the last function's reads and command-ring
commands, which ask for tags meanwhile, must still complete).

The fairness cases drive the transmit side at 24 bytes a cycle, counted as
the controller model counts a TLP (header and payload), while each function
keeps twelve 512-byte reads and twelve 512-byte writes open. A share is
counted in DMA bytes (payload of writes, requested bytes of reads) and must
be at least 95% of the function's weight share. The misbehaving VF case
first measures the two good functions alone and then beside each
misbehaviour for 20,000 cycles, and each must keep 95% of its link bytes.

The arbiter testbench follows every function whose weight is at least *M*
through each stretch of cycles in which it has a TLP ready, counted with the
32-cycle hold of the specification, BME set and no reset. It counts the
charged bytes of the function's TLPs as the controller model takes their
headers, and the replenishes of the arbiter. The highest and lowest values
of ``B_f - n * w_f`` in a stretch must lie within ``2 * w_f + 28 * M`` of
each other, which checks the bound of the Eboli-HIF Host Interface
Specification, section 7.4, on every interval of the stretch. The deficit of
such a function must stay at or above ``-4 * M`` and below
``2 * w_f + 8 * M``. The fairness, single-maximum and 4 KB phases fail if
any of their functions was followed for less than half their window, and
the single-maximum phases, with posted credits for one 512-byte write, fail
unless the function of MPS 512 was picked out of credit on a pass. The 4 KB
phase gives every function an MPS of 4 KB, so *M* is 4 KB, and mixes 4-byte
and 4 KB writes behind a slow link, which leaves refunds of almost *M*
waiting, while one function stops now and then for longer than the hold.
The figures that ``make test`` printed are given below.

==================================  ==========  =================  ==================
Phases                              *M*         Widest spread      Deficit range
==================================  ==========  =================  ==================
Every other phase                   512         4,608 of 18,432    -1,024 to 4,096
Largest reservation of 4 KB         4,096       29,160 of 147,456  -4,600 to 39,712
==================================  ==========  =================  ==================

The widest spread is that of a function of weight 2,048 at *M* = 512 and of
weight 16,384 at *M* = 4 KB, given against its bound, and the deficit of the
latter rose to 6,944 bytes above twice its weight.

In ``test_small_weight_deadline`` the two functions of weight 4,096 keep the
model's strict expectations. A write of the weight-64 function may be
answered OKAY or SLVERR, and SLVERR only from 7/8 of the completion timeout
after its acceptance, the earliest its eight-tick deadline can pass. As for
any request, an OKAY write must have all its data sent before its B
response, and every answer must come within the timeout plus the drain
bound. The case fails if no write of the small weight took half of that
earliest deadline. In ``make test``, at a completion timeout of 8,192
cycles, 69 of its writes were answered OKAY and one SLVERR, the longest
after 8,153 cycles against an earliest deadline of 7,168, and the longest
answer of the other two functions took 3,859 cycles.

The random test runs every function of the build. A rotating set of eight
functions sends DMA reads and writes of random IDs, lengths, alignments and
PASIDs to 4 KB, 64 KB and 2 MB pages and to pages that fault, with R and B
backpressure. The host reads registers, writes and reads back the GPU window
and floods doorbells, the GPU raises interrupts, and four functions move
pages between two frames of equal content and fence each move with an
invalidation and WAIT while DMA runs on those pages. Completions are split,
reordered and injected with every error kind of the root-complex model.
Between these, function resets, BME toggles, link down and ``rst_n`` occur
under traffic, each followed by an access in the first cycle after it ends.
Credit limits are drawn down to one header and the largest MPS of data, and
the block starts from a random state of every register and RAM that reset
does not clear. DRR weights are drawn from 512 to 4,096 bytes, the range
that the link-sharing bound covers (Eboli-HIF Host Interface Specification,
section 7.4), and smaller weights are left to
``test_small_weight_deadline``. The specification bounds shares and not
waits, so behind a credit limit for one maximum TLP a request can pass its
deadline at any weight. A request with no injected error, fault or reset to
explain it may therefore be answered SLVERR, but only from 7/8 of the
completion timeout after its acceptance, and CPL_TIMEOUT is accepted from a
function only while one of its reads is past that point or was answered
SLVERR there within the drain bound. The test prints how many requests
ended at their deadline. Besides the reference model's checks, the test
requires that no read of a moved page's old frame leaves after its WAIT
status, that the last forwarded value of every doorbell is the last
written, and that the window reads back what was written. An error event
that is not seen within its bound must be counted in ERR_LOST of its
function, which the test then reads and clears. An interrupt request taken
while a message of its vector is on its way to the link may be served by
that message or by the next (Eboli-HIF Host Interface Specification, section
4.4). A WAIT interrupt is such a request, taken when the controller accepts
the WAIT's status write, so it may share a message with other requests of a
vector that is still pending. A request taken up to the cycle in which its
function's reset after a link down ends is answered SLVERR, and a write
whose memory writes all left before the link went down is answered OKAY.
When several live reads of a function cover the chunk of an injected
completion error, the TLP does not tell which one it belongs to, so each of
them may answer SLVERR on that chunk and none of them must.

``make random-long`` runs the same test on eight more seeds for 600,000
cycles each, outside CI. It was run on seeds 101 to 108 on commit a550582,
and every seed passes (48 to 98 s a seed with two at a time). In an earlier run of the same seeds 44 of 19,713 requests
without another cause ended at their deadline, 36 of them on seed 102, all
from 7/8 of the timeout on.
Two failures of the first run, on seeds 101 and 102, came from the model's
attribution of an injected completion error to the oldest of two live reads
that covered its chunk. The block answered SLVERR to the younger one, and the
TLP cannot tell which of the two it belonged to, so the model now allows
either.

The same test was also run by hand on seeds 201 to 222 with
``make random-long RANDOM_SEEDS=...``. Eighteen seeds passed and four (203,
207, 210 and 211) failed on one fault of the root-complex model. To inject a
completion for the wrong requester, it copied the first completion of a read
and gave it the requester ID of the next function, whose MPS could be smaller
than the copy. The block then dropped it as malformed and logged MALFORMED
for that function, as the Eboli-HIF Host Interface Specification, section
8.1, requires, where the model expected CPL_UNEXPECT. The model now cuts the
copy to the MPS of its new function, and the four seeds and seeds 101 and 102
pass with it.

The error-path tests printed the figures below in ``make test``, at a
completion timeout of 8,192 cycles.

===========================  ===================================  ==============================
Test                         Figure                               Measured
===========================  ===================================  ==============================
``test_rx_error_flood``      malformed TLPs a beat                1.80, beside 2,311 read
                                                                  completions
``test_rx_error_flood``      cycles with ``rx_ready`` low         0
``test_rx_error_flood``      MALFORMED events logged              3,521 and 3,519 of 8,984 each,
                                                                  ERR_LOST set for both
``test_table_read_timeout``  joined read answered after           3,462 cycles (3.4 ticks)
``test_ring_read_stall``     ring stopped after the commands      7,572 cycles (7.4 ticks)
                             were rung
``test_ring_read_stall``     WAIT done after the error cleared    242 cycles
``test_walk_read_stall``     cold reads answered after            7,457 and 7,459 cycles
``test_ring_grant_window``   timeout answer after the tag fell    11 cycles, no read sent in 24
                             due (shortest timeout)               tries
``test_walk_grant_window``   timeout answer after the tag fell    10 cycles, no read sent in 24
                             due (shortest timeout)               tries, one request answered
                                                                  before its read fell due
``test_win_write_hung``      other function's doorbell, window    13, 10 and 45 cycles (13, 9
                             write and window read latency        and 49 alone)
``test_win_write_hung``      CA of the read behind the write,     4,470 cycles
                             WIN_TIMEOUT of 4,096
``test_ring_beside_itags``   WAIT latency of the other function   335 and 339 cycles (348 alone)
                             (both ring cases)
``test_fairness_weights``    shares, writes only                  14.3%, 28.6%, 57.1%
                                                                  (due 14.3%, 28.6%, 57.1%)
``test_fairness_weights``    shares, reads and writes             14.8%, 29.6%, 55.6%
``test_fairness_bad_vf``     kept beside 19,547 doorbell writes   100.9% and 99.2%
``test_fairness_bad_vf``     kept beside 91 faulting requests     98.6% and 99.2%
``test_fairness_bad_vf``     kept beside 179 function resets      99.7% and 98.5%
``test_win_slow_vf``         longest read beside a slow read      41 cycles (40 alone)
``test_win_timeout_late``    CA after a WIN_TIMEOUT of 4,096      3,615 cycles
``test_win_timeout_late``    CA with both IDs held                10 cycles
``test_win_hung_vf``         longest PF and VF read beside it     44 and 46 cycles (40 and 39
                                                                  alone), 2,590 retries all CA
``test_drain_bound``         answer after the timeout             994 cycles (bound 1,000)
``test_drain_bound_tag128``  the same with a 32 KB buffer         226 cycles (bound 1,000)
===========================  ===================================  ==============================

The random test passed on seeds 1 to 4 in ``make test``, each for 88,000 to
127,000 cycles, and no request without another cause ended at its
deadline.

4 Measured targets
==================

4.1 Method
----------

Each measured target is a case of ``dv/tests/ebl_perf.sv``, run as a test of
its own. A case prints its figure on a line that begins with ``EBL_FIGURE``
and fails when the figure misses the requirement. ``make test`` runs the
cases at their CI size. ``make perf-full`` runs them at their full size
(``+full``, listed in ``dv/tests/tests_full.txt``) and is not part of CI.

The read cases run the controller model at the Gen5 x16 link rate. The link
model charges 20 bytes for the header of each completion, so its payload
bandwidth with 64-byte completions is 90.1 bytes a cycle. The round trip is
800 cycles (1.5 us), varied by up to 100 cycles either way, and the
completions of every read are split at 64 bytes and sent in random order. A
rate is the bytes of every read but the first to complete, over the cycles
from the first response to the last. The cold walks before the first data are
left out, and any stall after it counts. Data that reaches the block before
the first response is counted too, so a figure can exceed 100% by a little.

The cases and their workloads are given in the next table.

======================  ===============================================================  ===============
Case                    Workload                                                         Quotas
======================  ===============================================================  ===============
``perf_read_bw``        four functions, one sequential stream of 512-byte reads each     a quarter each
                        through contiguous virtual memory, every page cold at its
                        first touch
``perf_page_per_read``  as ``perf_read_bw``, but every read touches a new page           a quarter each
                        (a stress case beyond the target's workload)
``perf_miss_stream``    one function, 4 KB reads over 16 pages held in the TLB as the    all of them
                        baseline, then a sequential stream with one read on each new
                        page
``perf_err_inject``     four functions of sequential 512-byte reads, each from its own   a quarter each
                        engine with 100 reads open, 200 to 1,600 cycles of latency
                        without the link model, one read in 500 of the whole stream
                        (all of them function 1's) gets an error, the eleven kinds
                        taken in turn, each pass started from invalidated translations
======================  ===============================================================  ===============

The quotas are the TAG_QUOTA, BLK_QUOTA and DESC_QUOTA registers, which the
test programs as a driver would for the active functions. The CI size is
4,000 reads for the bandwidth cases, 600 pages for each stream of the
TLB-miss case and 6,000 reads in each pass of the error injection. The full
size is 40,000 reads, 3,000 pages and 100,000 reads. The completion timeout T
is 32,768 cycles, except in the error injection at the CI size, where it is
16,384 cycles so that the timeouts of dropped completions land inside the
measured pass.

The error injection compares each function's rate in the pass with errors
with its rate in the fault-free pass. Both rates are taken over the window
in which every function has data under way, from the latest first response
of any function to the earliest last one. Each function issues its reads
from its own engine, so that a function slowed by its own errors cannot
hold back the issue of the others in the testbench, as the earlier case,
with one issue loop for all functions, did. Both passes start from
translations invalidated by INV_FUNC and WAIT, because a second pass over
the same addresses otherwise found the TLB and walker state left by the
first and ran up to 3.6% slower for some functions without any error.

4.2 Results
-----------

The figures below were measured on the RTL of this commit, at the CI size in
``make test`` (commit cc7ba05) and at the full size in ``make perf-full``
(commit a550582). The requirement of the error injection is that every
injected error is retired and logged within T plus 1,000 cycles of its
injection, and that the other functions lose under 5% of their fault-free
throughput.

========================================  ==============  ============================  ============================
Figure                                    Required        CI size (``make test``)       Full size (``make perf-full``)
========================================  ==============  ============================  ============================
Read bandwidth (``perf_read_bw``)         90%             96.7% of the payload          99.5% of the payload
Page per read (``perf_page_per_read``)    90%             69.7% of the payload          68.2% of the payload
TLB-hit baseline (``perf_miss_stream``)   90%             100.6% of the payload         100.1% of the payload
TLB-miss stream (``perf_miss_stream``)    90%             94.4% of the baseline         97.3% of the baseline
Slowest injected error                    T + 1,000       12,835 of 17,384 cycles,      32,708 of 33,768 cycles,
                                                          6 errors                      217 errors
Other functions under injection           over 95%        97.7% to 99.5%                101.9% to 102.5%
========================================  ==============  ============================  ============================

The page-per-read case is a stress case beyond the workload of the
read-bandwidth target (Eboli-HIF Known Issues, section 3). No unaffected
request returned wrong or misrouted data in either error injection run. At
full size the four cases took 115 s, 129 s, 66 s and 324 s, two at a time.
The read engine alone, with every lookup a TLB hit and a grant offered every
cycle, sends one 512-byte read request a cycle (``dma_rd_rate``, 200 reads in
200 cycles, ``make test``).

4.3 Review cases
----------------

The cases of the second design review round and the scattered cold misses
are in ``dv/tests/ebl_readpath.sv``. Their figures are given in the next
table, at the CI size in ``make test``. ``test_r13_neighbour_two_flips``
releases the held leaf line at 16 offsets from the arrival of the two
invalidations, from 24 cycles before to 60 cycles after.

==================================  ===================================  =======================================
Case                                Requirement                          Measured
==================================  ===================================  =======================================
``test_r13_neighbour_two_flips``    no stale translation after WAIT      passes
``test_r14_stale_walk_tags``        no SLVERR after stale walks          passes, 16 misses in 2,058 cycles
``test_r15_dead_prefetch_lines``    stream at 90% of its baseline        93.8% of the baseline
``test_r16_pool_vf63``              TLB-miss stream target at 63 VFs     94.4% of the baseline
``test_cold_scatter``               at most 258 cycles per walk          141 cycles per walk
==================================  ===================================  =======================================

The bound of ``test_cold_scatter`` follows from the specification. A walk is
at most five dependent table reads and eight walks run in parallel, so 48
misses need at most six rounds of five reads and one data read. Each read is
allowed the highest latency of the case (300 cycles) and 100 cycles through
the block, which gives 258 cycles a walk.

5 Mutants
=========

The mutant table ``dv/mutants/mutants.tsv`` holds 31 deliberate one-line
faults, 29 drawn with ``dv/mutants/draw.py`` across all twelve units and two
planted by hand, each named with the test that must catch it. ``make mutants`` applies each to a copy of
the tree and runs its test. A test that fails on the unchanged tree kills
nothing. Under ``make ci`` the verdicts on the unchanged tree are taken from
the test step, which runs the same tests on the same tree. Four rows left the table because the rebuilt read
engine, MMIO target and walker no longer hold their lines, and four rows
were drawn in their place (two in the DMA requester, one in the MMIO target
and one in the walker). Rows whose text moved were pointed at the line of
their own statement by ``dv/mutants/follow.py`` and checked by hand where the
text stands on several lines.

In this design ``m017`` left the table, because the MMIO target no longer
holds its line, and ``m036`` was drawn in the MMIO target in its place. Its
test, ``ebl_smoke``, was picked by hand. Five rows whose lines had moved
were pointed at them again by ``dv/mutants/follow.py``. ``m036`` then left
the table too, because the MMIO target keeps its requests in per-function
lists and no longer holds its line, so 29 rows remain. Rows whose lines moved
with the later changes name the same text at their new lines. The MSI-X
unit's register state machine is gone, and with it the line of ``m019``, a
condition of the write of a vector control word. Its row now names the
condition that writes the mask in the new register pipeline, with the same
operator and test. Every row was checked to name the text of its line.
``m037`` is planted in the MMIO target. It lets a posted request that only
logs an error leave while a finished register read without an error takes
the completion stage, and ``mmio_read_race`` must catch it. ``m038`` is
planted in the DMA requester. It cancels a withheld internal-tag grant only
while the tag is live, so a tag that the reset sweep marked a cycle earlier
keeps the reset reason, and ``test_flr_ring_itag`` must catch it.

24 rows are killed by their tests. Five that change only an index past the
end of an array, or a select that no index reaches at two functions, are
proved equal to the design by ``make mutant-equiv``. Two are waived with
their reasons in the table: the reset value of a flag that is read only with
a valid bit that resets to 0 in the same cycle, and the last piece number of
a TLP without data, which no reader uses.
Three mutants make their test fail by its own checks but then run on to the
wall-clock limit, because a failing test runs to its end. The runner counts
such a run as a kill only when the testbench reported the failure before the
limit. A run that reaches the limit with no failure reported kills nothing.

6 Protocol models
=================

``make model`` runs the two Murphi models described in the Eboli-HIF Protocol
Models. Both pass on commit a550582. The message model of the fence
explores 16,340 states in under a second, and the cycle model of the epochs
and the tag lifecycle 1,751,461 states in 25 s, with other runs beside it.
In an earlier sign-off run beside layout runs, under a load average near 56,
the cycle model stopped at its 300 s limit and failed. Each fix that the models found is
kept behind a constant, so that its counterexample can be reproduced, and
every counterexample has a directed top-level case (section 3).

7 Synthesis
===========

``make synth`` synthesizes every unit and the whole block at the default build
at the slow corner. Its setup, the table of all thirteen tops, the failing
paths and the nets of largest fan-out are given in the Eboli-HIF Synthesis
Notes, sections 4 to 6.

One ``make synth`` on commit 3930e54 passed all 13 tops. Every unit is built
at the default effort and meets the clock of 1,876 ps alone, by 1 ps (error
log) to 608 ps (function manager). The whole block is built at high effort
and meets it by 1 ps, with 1,534,441 cells and 319,592 um2. Its worst path
runs from a function number of the TLB's miss queue into the state of the DMA
requester's translation scheduler. The run took 1,255 s, with ``make ci``
beside it. At the default effort the whole block missed by 2 ps on commit
8ed18eb, on a path 45 cells deep from the registered ``link_up`` of the
function manager into a count of the read issue lists, and met the clock by
5 ps at high effort. The default effort was not run on the RTL of this
commit.

8 Coverage
==========

``make coverage`` runs every line of ``dv/tests/tests.txt`` under Verilator
with line, branch and user coverage, merges the runs with
``verilator_coverage`` and reads the figures back from the merged database.
It is a step of ``make ci``. The top-level tests of one build share one
binary. Each test file is copied into the build folder under its own module
name and picked at run time by a ``+suite`` plusarg, so the six top-level
builds compile once each. Every process that a test starts at time 0 is
placed behind its suite name, also one started apart from the test's main
process, such as the lost-event engine of the random test, and so is the
body of every ``always @(...)`` process in a test's own file. A test with
any other form of module-level ``always`` stops the build. The completion
monitor that two fence tests include is not guarded, so it records
completions in every run of its binary without changing any result. Every unit testbench line is built on its own,
because its parameters and defines differ.

Each top-level test is kept as a C++ class of its own, and its sequence code
is compiled without optimization, because it runs once a test step. The model
itself is compiled at ``-O1``. A unit testbench runs for seconds, so it is
compiled without optimization throughout. Pure functions are called rather
than inlined at each call site. Verilation, compiles and runs share
``COVER_JOBS`` job slots, by default the machine's core count up to eight,
through make's jobserver. A build folder keeps only its binary once it has
linked. Two builds are under way at once, or one per two
slots on more than four, the default build first and the other top-level
builds next, and the runs of a binary start as soon as it is built.

A run counts only when it reaches its pass line within the time-out of its
line in the test list. A run that stops writes no coverage data. It fails
the check unless its test is marked as a known issue in the test list or is
named in ``dv/cover/known.txt`` with its reason, and either way it is
reported as ``KNOWN`` with that reason.

Lines and branches are counted in ``rtl/`` only. The bound checkers
(``*_chk.sv``) and the testbench are not counted. A line is covered when one
of the statement blocks that contains it ran in any instance, and a branch is
one arm of an ``if`` or ``case`` point. Exclusions are listed in
``dv/cover/exclusions.txt`` with their reasons, and the report repeats each
one. An exclusion given as an unreachable default fails the check when its
first line no longer starts a ``default`` arm, so that an edit cannot move it
onto other code. The target is 90% of each figure. Where a figure is below it,
tests are to be added, not exclusions.

The required cover points are covergroups in ``dv/cover``, bound into the
units that hold their signals, so the unit testbenches count too.
``dv/cover/points.txt`` lists every bin that must be hit, and the report gives
the hit count of each. A bin that was not hit, or that no covergroup provides,
fails the check unless ``dv/cover/known.txt`` names it with its reason. The
points are listed below.

============================================  ==============================================
Covergroup                                    Bins
============================================  ==============================================
``cg_two_tlps`` (block ports)                 two TLPs a beat in each of the four
                                              arrangements, receive and transmit
``cg_bad_cpl`` (``ebl_cpl_buf_tags``)         UR, CA, CRS, poisoned, bad and unexpected
                                              completions, crossed with the lane
``cg_same_tag`` (``ebl_cpl_buf_tags``)        two completions of one tag in one beat
``cg_fault`` (block ports)                    every fault code
``cg_inv_race`` (``ebl_walker_slots``)        each invalidation kind in the cycle it turns
                                              a walk of its scope stale
``cg_neighbour`` (``ebl_walker_neighbour``)   a queued neighbour install dropped by an
                                              invalidation of its function
``cg_quarantine`` (``ebl_dma_tags``)          quarantine ended by time, and a retired or
                                              stale tag freed without quarantine by its
                                              terminating completion
``cg_reset`` (block ports)                    PF and VF function reset, link down and
                                              ``rst_n``, each within 64 cycles of a TLP
``cg_credit`` (``ebl_tx_credit``)             each credit class with room for one largest
                                              TLP but not two
``cg_window`` (``ebl_mmio_win``)              window reads answered OKAY, SLVERR, DECERR
                                              and CA at the window timeout
``cg_int_pool`` (``ebl_dma_itags``)           an internal tag request with the pool empty,
                                              at the function cap and held by the
                                              reservation
``cg_tag_withdraw`` (``ebl_walker_reader``)   a prefetch tag request withdrawn at the
                                              prefetch cap while its function is below
                                              the tag cap
============================================  ==============================================

8.1 Build time
--------------

Before the present build rules, the sequence code of ``ebl_regs`` became one
C++ function of 127,000 lines, because every driver task was inlined at each
of its calls in the test's ``initial`` block. The C++ compiler spent over 11
CPU minutes on that one file at ``-O1``, and the top-level binary of the
default build took 2,254 s with ``make -j2``. Under the present rules the
same binary takes 56 CPU seconds to verilate and 670 to compile.

The coverage step of the ``make ci`` run on commit cc7ba05, with
``COVER_JOBS`` 8 and nothing else running, built its 32 binaries (six
top-level builds and 26 unit testbenches) and ended last, 2,972 s after it
began. The test and mutant steps ended after 2,299 s and 2,317 s. The
last ``make ci`` measured on the CI machine took 3,276 s (Eboli-HIF Known
Issues, section 4).

8.2 Results
-----------

On commit cc7ba05 ``make coverage`` reached 98.8% of lines (3,895 of
3,943) and 96.7% of branches (2,304 of 2,382), with all 52 cover points hit,
merged from the runs of 187 of the 195 tests of the list. The other eight are
listed as known (Eboli-HIF Known Issues, section 2). They are
``perf_page_per_read``, the stress case, ``cpl_buf_unit_dup``, and five storm
seeds and one random seed that stop under Verilator only. The figures by RTL folder are given below.

==============  =====================  =====================
RTL folder      Lines                  Branches
==============  =====================  =====================
``cpl_buf``     422 of 422, 100.0%     217 of 222, 97.7%
``ctx_cache``   27 of 27, 100.0%       20 of 20, 100.0%
``dma_req``     844 of 846, 99.8%      638 of 658, 97.0%
``err_log``     68 of 71, 95.8%        45 of 50, 90.0%
``func_mgr``    36 of 36, 100.0%       22 of 22, 100.0%
``inval``       437 of 449, 97.3%      203 of 212, 95.8%
``lib``         50 of 50, 100.0%       64 of 70, 91.4%
``mmio``        552 of 567, 97.4%      309 of 320, 96.6%
``msix``        119 of 119, 100.0%     90 of 90, 100.0%
``pkg``         0 of 2, 0.0%           none
``rx_parser``   162 of 168, 96.4%      84 of 88, 95.5%
``tlb``         244 of 244, 100.0%     98 of 98, 100.0%
``tx_arb``      354 of 356, 99.4%      196 of 200, 98.0%
``walker``      580 of 586, 99.0%      318 of 332, 95.8%
all             3895 of 3943, 98.8%    2304 of 2382, 96.7%
==============  =====================  =====================

Every folder is at 90% or more in both figures. The two lines of ``pkg``
are a constant function that runs during elaboration only, and they are
counted as missed. The six exclusions of ``dv/cover/exclusions.txt`` are
defaults of state machines whose every state has its own arm, which the
state register cannot reach.

All 52 cover points were hit. The bus-master fault
(``cg_fault.code_cp.bme``) is hit by ``closure_fault_bme_record``, whose
walk faults with BME while its read waits in the queue behind others, so
that the read reaches its queue head after BME is set again and the fault
record is written.

``test_win_hung_vf`` ran out of its 300 s limit because its four retry
threads never stopped. Their stop flag was a local of the test task, which
the threads only read, and Verilator copies such a local into each thread
as it forks, so the later write of the parent did not reach them. The flag
is now a variable of the test module.

``ebl_resets`` brought the link up 200 cycles after it fell, while the
function resets started by the link going down were still running. They take
565 cycles, as ``make test TESTS=ebl_resets`` now notes. A host read or DMA
request in that window is answered UR or SLVERR, as the specification
requires, where the test expected success. The test now holds the link down
until every function has pulsed ``flr_done``. A request accepted at the clock
edge where an FLR or a link change was presented was also judged by the order
in which a simulator runs the test and the DMA masters at that edge. The model
now takes the link state, and marks the live requests, at the negative edge
where the change is presented. In the same way, a TLP that the block sent at
the last edge before an ``rst_n`` reset could be checked by the root complex
model after the test had already forgotten its request, so the test now
forgets the requests half a cycle after the first edge of the reset. The
simulator shows the first fault too, on seed 2, where the first register read
after link up was answered UR.

Both tests reach their pass lines under Verilator in
``make coverage TESTS="ebl_resets test_win_hung_vf"``, in 101 s and 8 s.

``test_walk_grant_window`` stopped under Verilator because of the test, not
the design. The case took the SLVERR answer of the DMA request that waits for
the walk as the deadline of the walk's table read. The two deadlines differ.
The request times out eight ticks after its acceptance, and the table read
eight ticks after its tag is taken, about 11 cycles later. When a tick began
between the two, the request was answered a tick before the read fell due, and
the case returned the non-posted credit while the read was still valid. The
read then left within its own deadline and got an ordinary completion, which
the case took for a late answer. The tag contract held in every trace. Only
Verilator showed it on seed 1 because its random stream placed one try at the
end of a tick, and the simulator shows the same on seed 2. The case now waits
for the tag itself to fall due, and one try issues its request 6 cycles before
a tick, so that this order is exercised in every run. The ring reader's case
waits while the ring read holds its tag, so it cannot make the same mistake.

``dma_quar_lowered`` reached its watchdog under Verilator only. Its
testbench set ``arvalid`` in one place of a task and cleared it in another,
and when a read was offered at the edge that took the previous one,
Verilator ran the clear last, so the read was never offered. ``arvalid`` now
has one driver, from counts of reads offered and taken, and the run passes
under both simulators.

``test_fairness_weights`` once fell short of its share check under
Verilator, because the testbench's DMA master stopped picking behind a
function blocked on one ID (Eboli-HIF Design Review Record, C11 and C12). The
master now passes over such a function, and the test reaches its pass line
under Verilator and passes its share checks there.

9 Formal proofs
===============

``make formal`` runs one SymbiYosys job for each file ``dv/formal/*.sby``.
Each job has a prove task and a cover task. The cover task shows that the
situation the property guards is reached within 16 cycles, so the proof is
not vacuous. The tag job's cover needs 40 cycles, because the reset
quarantine and a tag's own quarantine last 17 ticks each. It skips the steps
before 40, which a run without the skip (7 minutes) showed cannot reach the
cover point. A job passes only when both tasks pass, and a failed, undecided
or timed-out task fails it. Every harness drives the unit's inputs freely,
constrained only by the contracts of the Eboli-HIF Unit Interfaces, and holds
reset in the first cycle. Each property is also a concurrent assertion in the
unit's bound checker, so it runs in every test. The tag job's harness assumes that a user asks for a
transmit grant only on a tag granted to it and that the buffer never gives
back an internal tag in its grant window. Neither is asserted in this form
by a checker. It proves that a cancelled tag stays marked until its
retire leaves, not that the retire is eventually picked.

===================  =========================================  =====================================
Job                  Unit and size                              Property
===================  =========================================  =====================================
``ebl_fence``        ``ebl_dma_fence``, two functions, six      a request counted under the epoch that
                     release ports                              is no longer current keeps its
                                                                function's ``noncur_idle`` low until
                                                                it is released
``ebl_tlb``          ``ebl_tlb_array``, four entries            no lookup compared after an
                                                                invalidation of its page hits, until
                                                                the page is installed again
``ebl_xfence_tlb``   ``ebl_tlb``, two functions, four entries,  a hit that uses a translation of the
                     four misses                                page made before an invalidation of
                                                                it is answered only in the next
                                                                cycle, with the epoch from before the
                                                                flip
``ebl_xfence_desc``  ``ebl_dma_xsched`` with ``ebl_dma_desc``,  a hit taken from the TLB is counted
                     two functions, four descriptors            once, for the descriptor's function
                                                                and under the epoch of its answer,
                                                                on lane 0 while its lookup still
                                                                holds the function busy, and a
                                                                picked head carries the function
                                                                and count of its descriptor with
                                                                the epoch of that count, and takes
                                                                no count once it was handed over
                                                                untranslated
``ebl_xfence_inv``   ``ebl_inval_exec``, two functions          an invalidation or a WAIT of a
                                                                function goes only two cycles after
                                                                a sample of ``noncur_idle`` taken at
                                                                least four cycles after its last
                                                                flip, with no flip since
``ebl_xfence_wr``    ``ebl_dma_wr``, two functions              a write keeps its count until the
                                                                controller has taken all its TLPs:
                                                                each carries the write's function
                                                                and epoch, only the final one is
                                                                marked last, and a write cut off
                                                                releases its count only when none
                                                                is outstanding
``ebl_xfence_rdt``   ``ebl_dma_tags`` with ``ebl_dma_itags``,   the count of a read tag is released
                     two DMA and two internal tags, two         exactly once, in the cycle after the
                     functions                                  buffer gives the tag back, under the
                                                                function and epoch it was allocated
                                                                with, which the pool holds for the
                                                                tag while it is outstanding, no
                                                                memory read leaves for a tag that
                                                                is not outstanding or was retired,
                                                                and no read tag is given back while
                                                                it is on its issue list
``ebl_xfence_rd``    ``ebl_dma_rd`` with ``ebl_dma_rd_split``,  a read committed to the splitter is
                     two functions                              counted and adds its chunks less one
                                                                under the function and epoch it was
                                                                picked with, a dropped read releases
                                                                its own count, and the read takes
                                                                exactly one tag a chunk, each with
                                                                its function and epoch and sent to
                                                                the issue lists with its function
``ebl_tags``         ``ebl_dma_tags`` with ``ebl_dma_itags``,   no tag is handed out while
                     two DMA and two internal tags, two         outstanding, within 17 quarantine
                     functions, deadline and quarantine ticks   ticks of its last issue after a
                     stepped freely                             release with quarantine, in the
                                                                reset quarantine, or while a retire
                                                                for it is on its way to the buffer,
                                                                no internal tag is retired while a
                                                                read granted on it has not been
                                                                accepted by the controller or
                                                                dropped, an internal read dropped
                                                                at a link down leaves the list and
                                                                has its tag retired, a grant names
                                                                the tag taken for its user two
                                                                cycles before with no retire marked
                                                                on it, and an internal tag never
                                                                granted since its take is retired
                                                                once and only as a cancel
``ebl_blocks``       ``ebl_dma_blk``, 16 blocks in eight banks  no block is handed out while it is
                                                                out, and a chunk covered by the
                                                                reservations finds a head, or a
                                                                refill under way, in every bank it
                                                                takes
``ebl_drain``        ``ebl_cpl_buf_drain``, four DMA tags,      every block of a chunk, completed or
                     four slots, 32 blocks                      retired, is freed once and on one
                                                                lane while the chunk holds it, and
                                                                before its tag is released
===================  =========================================  =====================================

The assumptions are these. The fence harness releases a request only under
the epoch it was counted with and never more requests than are counted,
with fewer than 1,000 in flight per function and epoch. The TLB harness
never installs a page that an invalidation in the same cycle covers, which
``ebl_tlb`` guarantees by dropping such a walk result and its checker asserts
(``a_inv_no_install``). The replacement tree is replaced in the TLB proof by
a victim that the harness chooses freely each cycle, which covers every
choice of the tree.

The tag harness keeps a shadow of every tag built from the unit's ports
alone. A tag is outstanding from its allocation to its release by the buffer,
and a tag released with quarantine counts ticks from its last issue, which
is its allocation, its hand-off or a read accepted by the controller. The
tick advances by at most one a cycle, so the proof holds for any tick rate.
The reset quarantine is held for 17 ticks after reset, and a retire is on
its way to the buffer in the cycle it leaves and the three cycles after, as
the buffer applies it three cycles later. A burst commits its tags outside
the reset quarantine and only against the free count, and allocates no more
tags than it has reserved. A request older than eight ticks takes no tag.
The issue list hands off or flushes only DMA tags on it. The controller
accepts a read only for an outstanding tag or one inside its quarantine, and
an internal read of an outstanding tag only after its grant was reported.
The buffer releases a tag once per allocation, never on both lanes in one
cycle, and an internal tag only after a read granted on it has left. The
transmit arbiter grants a read on an outstanding internal tag at most once
per take and only while its user had not seen the tag due in the cycle
before, and the user reports the grant two cycles later. Internal requests,
drops, quiesce and the quarantine flag of a release are free. Four tags, two
of each kind, give every interaction of the pool that the property involves:
a find-first that passes over a busy tag, a retire lane holding tags of both
kinds and releases on both lanes in one cycle.
Because a quarantined tag leaves only in a cycle where no retire for it is on
the lane (Eboli-HIF Microarchitecture, section 3.6), the proof needs no bound
on the tick period. The cover task runs on DMA tag 0 alone, with a tick in
every cycle and the other inputs fixed, to reach the end of a quarantine in
few solver steps. Its trace is also a trace of the prove task's inputs.

The block harness commits a reservation only when it fits, takes one to
eight blocks a chunk from the reservations in order and only while the lists
are ready, and frees only blocks that are out, never two of one bank in a
cycle. The helper assertions place every block below its bank's fresh count
in exactly one of three places (out, the list head or the list RAM between
its pointers) and equate each bank's unreserved count with its free blocks
less those reserved and not yet handed out.

The drain harness writes read contexts as the Eboli-HIF Unit Interfaces,
section 13, describes them. A slot is opened again only after its
``slot_free``. Its context writes come in chunk order, each for a tag that
has been released, and are not interleaved with those of another slot. A
chunk spans one to eight blocks in consecutive banks, and no block goes into
a context while a chunk holds it, which is the requester's half proved by
``ebl_blocks``. The pick that the read order unit makes after ``arm`` comes
once per opening of a slot, after its last context write, with the chunk
count of the arm and with the error flag only for a slot without tags. It
follows a cycle of ``pick_ready``. These pick rules belong to the order unit
and not to an interface, so the buffer's checker asserts them in every test
(``pick_once``, ``pick_chunk_count``, ``ctx_before_pick``). The tag state
look-up (``drain_okay``, ``drain_quarantine``), the written and queued flags
of the blocks, the read data and ``rready`` are free, so any chunk can be
drained as completed or as retired and any beat can stall. One block, chosen
freely in the first cycle and then held, is followed, and it stands for
every block. Four tags and four slots give a slot of several chunks fetched
over several cycles, a slot answered SLVERR, full chunk and slot FIFOs, and
a tag allocated again right after its release. Chunks keep their full size
of up to eight blocks and five beats, starting in either half of a beat. The
helper assertions tie the slot FIFO, the fetcher, the link RAMs and the
chunk FIFO to a shadow of every tag and slot, and place the watched block in
the positions of its chunk that have not yet been freed.

The TLB proof tracks page 0 of function 0 and PASID 0. The array compares
keys only as equal fields or equal prefixes of their exclusive or, so any
other page gives the same outcomes with every key XORed with it. The other
keys differ from the tracked page only in VPN bits 0, 4, 9 and 12 and in the
lowest PASID and function bit, which gives every outcome of each size and
range compare. With free 36-bit keys the solvers did not finish a proof or a
search deeper than nine cycles in 15 minutes on the shared machine.

The harness of ``ebl_xfence_tlb`` drives each function's epoch as the
invalidation unit does, toggled by every invalidation of the function. The
tracked invalidation is any one that covers the tracked page, chosen freely.
The TLB stores and forwards the frame without looking at it, so the top frame
bit of a walk result is set exactly when the result is delivered after the
tracked invalidation. By the walker's contract, a walk made stale by an
invalidation is never answered with its old result and no neighbour is sent
in the cycle of an invalidation of its function, so a result with that bit
set is a translation made after the invalidation. The keys are restricted
as in the array proof and by the same argument. Lookups, cancels, quiesce,
walk-ready and the busy flags are free, and the real pseudo-LRU tree is used.

The harness of ``ebl_xfence_inv`` leaves ``noncur_idle``, the ring state and
the command lines free. Its one assumption is that a WAIT is ended only after
it was issued, which the status write path of the same unit provides. It is
not a contract of the unit interfaces and is not proved, but the checker of
the invalidation unit asserts it in every test (``a_wait_end_issued``).

The harness of ``ebl_xfence_wr`` follows one witness write, told apart by an
ID that no other write uses, which loses nothing because the engine carries
the ID without looking at it. The descriptors pick a write only for an idle
function and count every write whose translation hit, which the requester's
checker asserts (``a_wr_pick_idle``, ``a_wr_pick_counted``). Grants follow the
transmit source contract. The controller answers each accepted TLP once, in
the order of the function's requests, and holds fewer than 128 TLPs of a
function, so the engine's 8-bit count of them cannot wrap. The requester's
checker asserts the order in every test (``a_wr_done_order``). Payload lines,
B responses, faults and the deadline tick are free.

The harness of ``ebl_xfence_rdt`` keeps the contracts and helper assertions of
the tag job, with the same sizes, and adds a shadow of the function and epoch
each DMA tag was allocated with. A read tag is released by the buffer only
while it is outstanding, and only after its memory read left or its retire was
sent to the buffer. The issue list pushes a tag once after its allocation and
hands off or flushes only pushed tags. The cover task ticks in every cycle and
sends no internal request. It skips the first 18 steps, because no tag is
allocated in the reset quarantine of 17 ticks.

The harness of ``ebl_xfence_rd`` follows one witness read, told apart by
its slot, which the engine carries without looking at it. The witness may be
sent back to its queue and picked again until it is committed or dropped.
The descriptors pick a read only in the cycle after the engine had room,
count every read whose translation hit, and keep a descriptor's function,
epoch and count while it waits. A read that the front found good lies in one
4 KB page. The requester's checker asserts these in every test
(``a_rd_pick_free``, ``a_rd_pick_counted``, ``a_rd_pick_page``,
``a_fence_pick_epoch``). The helper assertions place the witness in at most
one live entry of the head queue or the burst queue and tie the chunk walk
of the burst at the head to the tags it has taken. Quotas, pool space, block
lists, the tag numbers, internal contexts, rejects and MRRS are free. The
block identifiers are 4 bits wide instead of 11, as the engine only carries
them.

The harness of ``ebl_xfence_desc`` drives the front, the TLB and both engines
freely. The front accepts a descriptor, for a valid function, in the cycle
after it takes it from the free list, which the requester's checker asserts
(``a_front_accept``). Lane 0 answers only the lookup sent two cycles before,
and lane 1 carries only hits and faults (Eboli-HIF Unit Interfaces, section
9). The read engine ends at most one head a cycle, and only for a function of
which it holds a head. A head sent back or yielded ends the younger heads of
its function with it, and a pick of that function that arrives in that cycle
or the next. The requester's checker asserts this too (``a_rd_end_held``).
Statuses, epochs, frames and faults, the timing of the lane-1 answers, bus
mastering, quiesce, ``miss_full``, the write data flags, the deadline tick and
the engines' room are free. The head data of each descriptor is its own index,
which the store carries without looking at it, so a pick names the descriptor
it came from. Four descriptors of two functions give lists of several
descriptors of either function, reads picked ahead of the head the engine
holds, a retry put back at the front of its list and a descriptor used again
after it was freed. The helper assertions walk every untranslated list and
function queue from its head to its tail over its count, tie the read pick
pointer to the position the engine has reached, place every lookup in exactly
one pipeline stage and tie the flags and RAM words of each descriptor to its
shadow.

The descriptor proof found a fault, which is fixed in ``ebl_dma_desc``. A read
or write head that is urgent (past its deadline, or of a function with bus
mastering off) can be taken while its lookup is still in the TLB. A hit that
landed in the cycle of the take, or later while the engine held the head, was
counted, but the head was handed over uncounted. The engine never released
that count, so the function's non-current epoch stayed busy and the next
invalidation WAIT of the function would not end. The store now hands a hit of
the take cycle over with the head, with its epoch. After the take it neither
counts a later answer nor marks the head translated, so the engine answers it
with an error as before. The unit test ``dma_urgent_hit`` lands the hit in the
cycle of the take and one and two cycles after it, and checks that the epoch
of the hit is idle once the function's epoch has flipped. It fails on the
store before the fix. Synthesized alone right after the fix, the DMA
requester met the clock by 4 ps (``make build/synth/ebl_dma_req.result``, one
step of ``make synth``), and by 46 ps after the later change of its
descriptor store (section 7).

The results below come from ``make formal`` in the ``make ci`` run of
section 2, where two jobs stopped at their time limit under load and then
passed when run again alone. Every proof is unbounded, because k-induction at the depth given
closes with the helper assertions of each harness, which state the shadow
counts and maps that the property needs.

===================  =====================================  ==================================
Job                  Prove task                             Cover task
===================  =====================================  ==================================
``ebl_fence``        proved by k-induction, depth 3         reached in 3 cycles
``ebl_tlb``          proved by k-induction, depth 3         reached in 5 cycles
``ebl_xfence_tlb``   proved by k-induction, depth 3         reached in 5 cycles
``ebl_xfence_desc``  proved by k-induction, depth 3         reached in 8 and 10 cycles
``ebl_xfence_inv``   proved by k-induction, depth 7         reached in 12 cycles
``ebl_xfence_wr``    proved by k-induction, depth 3         reached in 9 cycles
``ebl_xfence_rd``    proved by k-induction, depth 3         reached in 5 and 6 cycles
``ebl_xfence_rdt``   proved by k-induction, depth 3         reached in 24 cycles
``ebl_tags``         proved by k-induction, depth 3         reached in 40 cycles
``ebl_blocks``       proved by k-induction, depth 3         reached in 6 cycles
``ebl_drain``        proved by k-induction, depth 2         reached in 9 to 11 cycles
===================  =====================================  ==================================

None of the new proofs passes on a planted fault: the epoch sampled in the
select stage, a ready miss kept through an invalidation of its page, the
wakeup of such a miss delivered, a settle time of three cycles, a fence that
ignores a flip in the sampled cycle, a write cut off that releases its count
with TLPs outstanding, the last mark set one TLP early, a TLP given the
epoch of another function, a read tag's count released for an internal tag,
under the function of the other lane's tag or under the epoch of the tag's
previous read, a tag given the epoch of the next burst, a chunk walk that
ends one chunk late, a dropped read that releases a count it never had, or a
read sent to the issue lists with the function of the next burst. The read
faults were run as bounded searches of 12 (engine) and 24 (tags) cycles from
reset, which found a trace for each. The drain proof fails on a drained
chunk one block short and on a beat that frees the block past the end of
its chunk. Bounded searches of 12 cycles from reset on the descriptor
harness found a trace for each of six planted faults: the store before the
fix, the fix without the mark of a head taken untranslated, a hit of the take
cycle handed over although it was not counted, the last lookup stage left
out of the busy vector, lane 1 given the epoch of lane 0, and a lane-1 count
given the function of the lane-0 descriptor.

The properties of ``ebl_xfence_tlb`` and ``ebl_xfence_wr`` follow a marked
frame or a witness ID that a test does not have, so the bound checkers assert
the steps they rest on instead. The TLB's checker asserts the epoch of each
lane (``a_lane0_epoch``, ``a_lane1_epoch``) and the removal of ready misses
by an invalidation (``a_inv_ready_gone``, ``a_inv_no_wake``), and the
requester's checker asserts that no memory write is taken while its count is
zero (``a_fence_write_held``). The properties of the two read jobs are
asserted for every read and tag by the requester's checker
(``a_fence_read_commit``, ``a_fence_read_drop``, ``a_fence_read_tags``,
``a_fence_read_tag_count``, ``a_fence_read_issue``, ``a_fence_read_release``,
``a_fence_read_release_epoch``, ``a_fence_read_sent_live``,
``a_fence_read_release_unlisted``). The properties of ``ebl_xfence_desc``
are asserted for every descriptor by the same checker
(``a_fence_result_once``, ``a_fence_result_lanes``, ``a_fence_hit_counted``,
``a_fence_look_stages``, ``a_fence_look_busy``, ``a_fence_pick_epoch``).

The jobs form a chain for an invalidation of a function broadcast in cycle
*i*, which flips its epoch from *e*. By ``ebl_xfence_tlb``, a hit that uses a
translation made before *i* of a page in the invalidated scope is answered
only in cycle *i+1*, and carries *e*. By ``ebl_xfence_desc``, such a hit is
counted under *e* for the function of its descriptor, on lane 0 while its
lookup still holds the function busy, and the descriptor goes to its engine
with that count and epoch. A descriptor that its engine already holds
untranslated takes neither the count nor the translation. By ``ebl_fence``,
``noncur_idle`` stays low after the flip while any request is counted under
*e*. By ``ebl_xfence_inv``, a WAIT that completes in cycle *c* sampled
``noncur_idle`` high in cycle *c-2*, no earlier than *i+4*, and an
invalidation that would make *e* current again waits the same way. Every
request counted under *e* has therefore been released before the WAIT
completes. By ``ebl_xfence_wr``, the release of a DMA write comes only after
the controller has taken every TLP of it, so no such write leaves after the
WAIT. By ``ebl_xfence_rd``, a DMA read keeps the count it was picked with
until it is dropped, or hands it to exactly one tag a chunk, each allocated
under the read's function and epoch. By ``ebl_xfence_rdt``, each tag's count
is released only after the buffer has given the tag back, which is never while
the tag is on its issue list, and no memory read leaves once its tag was
retired. A tag whose deadline passes on an issue list is dropped there, so the
chain holds for every read, given that the issue list sends and drops only the
tags it holds. The requester's checker asserts this contract
(``a_fence_read_sent_live``), and ``ebl_fence_stale`` drives the drop.

The issue lists, which carry a read from the splitter to the controller,
are not in a proof. The requester's checker asserts in every test that no
memory write is taken by the controller, and no memory read tag is issued,
while the count of its function and epoch is zero (``a_fence_write_held``,
``a_fence_read_held``), and that no release exceeds the count
(``a_fence_no_underflow``). The assumptions of ``ebl_fence``, that a request
is released under the epoch it was counted with and never more often than
counted, rest on ``ebl_xfence_desc`` and on the read and write jobs.

The tag and block jobs took under 25 seconds each, prove and cover tasks
together, on one core of the shared machine, and the drain job about two
minutes. The drain's induction uses the Bitwuzla solver,
because Boolector and Yices had not finished its step after five minutes.
The read jobs took 34 seconds (``ebl_xfence_rd``) in ``make formal
FORMAL_JOBS=1`` and 24 seconds (``ebl_xfence_rdt``) in ``make
build/formal/ebl_xfence_rdt.result``. In a later run of
``make formal FORMAL_JOBS=1``, which took 5 minutes 21 seconds for all 11
jobs, the descriptor job took 70 seconds, its prove and cover tasks running
side by side.

The block property is proved in two halves. By ``ebl_blocks``, the free lists
never hand out a block that is out, and a chunk covered by the reservations
always finds its blocks, given that the buffer frees only blocks that are out.
By ``ebl_drain``, the drain frees every block of a chunk exactly once before
the chunk's tag goes back, given that no block is handed out while it is out.
The buffer's checker (``ebl_cpl_buf_chk``) asserts the same in every test at
the size of the build. It holds every block of a DMA chunk from its context
write until its free and asserts that the tag is released only with none left.

10 Layout
=========

``make pnr`` lays out the twelve units at the layout build (3 VFs, 32 TLB
entries, 128 tags and a 32 KB buffer) on the ASAP7 platform of the stock
flow, at 533 MHz with both corners. One call runs the units side by side,
``PNR_PARALLEL`` at a time and the largest first, and records the commit in
``build/pnr/commit``, which ``make pnr-report`` prints. The build, the
settings and the pass conditions are given in the Eboli-HIF Synthesis
Notes, section 7.

``make pnr`` was called once with its default settings (four cores a unit,
two units at a time on the eight-core machine), from a clean clone with an
empty home folder, on commit 594ca0d, whose RTL differs from that of the
other steps of section 2 only in the bound checkers of the walker and the ring
unit. It synthesized the block at the layout build, ran the
gate-level check, and laid out and proved all twelve units, in 3,564 s, with
``make synth``, ``.ci/run`` and the steps outside CI running beside it.
Every unit passes every check.

* The DMA requester keeps M5 off the pin columns of its register files
  before global routing (Eboli-HIF Synthesis Notes, section 7.2), because
  two neighbouring read-data pins taken up to M5 could otherwise put both
  via stubs on one M5 track, against its end-of-line rules.
* The MMIO target keeps every register in the layout synthesis and through
  the floorplan step, so each of its 17,535 registers of the RTL has a
  partner in the proof. Its RTL reads no array past its end, and its proof
  assumes no reset. It passed in 16 s with a peak of 647 MB. Keeping the
  registers cost the unit about 25,500 cells and 2,700 square micrometres
  after layout, as measured on commit ffcfc04.

The completion buffer routes without a fault since its register files are
moved onto the tracks (Eboli-HIF Synthesis Notes, section 7.2). No ECO or
metal patch is used, and none is in the tree. ``make pnr-report`` printed
the table below.

Slacks are in ps on the extracted parasitics of the routed layout, at the
slow (WC) and fast (BC) corners, and area is in square micrometres with the
macros. Cells exclude fillers, taps and end caps.

=================  =======  =======  ========  =======  ========  =======  =====  ========  =========  ======
Unit               Cells    Area     Setup WC  Hold WC  Setup BC  Hold BC  DRC    Unrouted  Proof      Result
=================  =======  =======  ========  =======  ========  =======  =====  ========  =========  ======
``ebl_func_mgr``   3,125    347      914       15       1069      23       0      0         pass       pass
``ebl_msix``       8,062    1,416    261       43       883       23       0      0         pass       pass
``ebl_inval``      27,269   6,784    189       56       702       4        0      0         pass       pass
``ebl_err_log``    32,317   4,933    720       54       930       25       0      0         pass       pass
``ebl_rx_parser``  35,536   4,464    673       41       918       29       0      0         pass       pass
``ebl_tlb``        40,934   5,374    238       77       702       35       0      0         pass       pass
``ebl_tx_arb``     66,938   8,123    90        59       628       26       0      0         pass       pass
``ebl_mmio``       100,958  13,082   192       61       690       27       0      0         pass       pass
``ebl_ctx_cache``  60,461   8,326    562       75       984       34       0      0         pass       pass
``ebl_walker``     177,760  23,839   40        53       595       21       0      0         pass       pass
``ebl_dma_req``    383,171  75,019   1         49       590       12       0      0         pass       pass
``ebl_cpl_buf``    442,932  90,825   94        58       763       16       0      0         pass       pass
=================  =======  =======  ========  =======  ========  =======  =====  ========  =========  ======

Every unit meets setup and hold at both corners, has no open net, routes
without a violation, and has its routed netlist proved equal to the RTL.

The router faults of the earlier runs sat on M4 at the pins of register
files. A register file has its signal pins in one column on M4, each 0.024 um
wide and 0.024 um from the end of a supply rail, and where an M5 track ran
over that column or just inside it the router could not clear the spacing
faults at the pins. The invalidation unit now places its register files by
hand, and the DMA requester moves each of its register files by less than one
track after the macro placer, so that every pin column lies halfway between
two M5 tracks. The invalidation unit's earlier layouts left 470, 335 and 741
violations, and the DMA requester's 317, 433, 2,058 and 1,283, and two trials
with wider halos and set-back rows left 1,822 and 362.

Each proof first shows the routed netlist equal to the unit's synthesized
module with registers paired, and then the block's top module with the
routed unit below it equal to the RTL, with the other units as boxes. The
proofs of ``ebl_func_mgr``, ``ebl_tlb`` and ``ebl_ctx_cache`` hold for any
value of an x of the RTL. The reference of every other unit holds an x from
its RTL (a constant, an index past the end of an array or a memory read), so
its proof takes such an x as any value that serves. The MMIO target's
reference holds only an x of a constant. No proof assumes a reset. The proofs
took 2 s (function manager) to 1,076 s (walker), with peaks of 180 MB to
3.3 GB.

Once the clock tree is built, every flop and macro pin fed from an input port
misses hold by about its clock latency less the 50 ps minimum input delay.
The clock tree is built balanced, with at most 40 ps of skew, and hold
repair pads those paths with buffers. The repair on the routed layout then
mends what extraction finds.

The flat netlist of the whole block synthesized at the layout build passes
``ebl_smoke`` in the simulator from X, and every control output of the
block was known in each of the 409 cycles after reset (``make pnr``, gate
level).

11 Not run
==========

Every step was run on the RTL of this commit (section 2). ``make pnr`` ran
whole in one call and passed every check (section 10).
