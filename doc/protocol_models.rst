=====================================
Eboli-HIF Protocol Models
=====================================

1 Models
========

The invalidation fence and the tag lifecycle are model-checked in Murphi with
rumur. Two models are kept in ``dv/murphi``:

- ``ebl_fence.m`` models the fence protocol as messages between the DMA
  requester, the TLB, the walker, the invalidation unit, the controller and
  the host.
- ``ebl_epoch.m`` models the same units cycle by cycle, with the epoch
  counts, the two-stage lookup, the walk-delivery stage and the tag
  lifecycle of the completion timeout and quarantine.

``make model`` runs ``dv/murphi/run_models.sh``. The script generates each
verifier with rumur, compiles it with ``-O2 -mcx16``, runs it with a limit of
300 s and exits non-zero if a model reports an error or runs out of time. The
run is not part of CI.

Every decision that a model needed is a constant at the top of its file. The
value in the file is the one the design must follow. Setting a constant to its
other value reproduces the counterexample given in section 5. The traces in
section 5 were produced with verifiers generated with ``--threads 1``, so that
the search is breadth first and each trace is a shortest one.

2 Message model
===============

2.1 Contents
------------

The model holds one function with two pages and one DMA request, which is
either a read or a write. The request is looked up in the TLB, which starts
either cold or with both pages cached. A miss parks in the miss buffer and
starts the only walk, which takes one of two internal tags and issues one
table read. The invalidation unit executes a ring of three commands in order:
INV, INV and WAIT. The driver picks the page of each INV and updates that
page's PTE before it posts the command. Each PTE carries a version, and a
translation is stale when its version is older than the PTE's.

TLPs wait in the transmit queues until the controller accepts them, and then
travel on the link to the host. The link follows PCIe ordering. A posted
request may pass a non-posted one, non-posted requests may pass each other,
and nothing passes a posted write unless the later write has relaxed or
ID-based ordering. The host executes each TLP when it reaches memory. A table
read returns the PTE as it is at that moment, and the WAIT status write tells
the driver that the fence is done.

Each unit is a set of rules, one for each message it takes. A message that
arrives in a state that does not expect it is an error.

2.2 Omissions
-------------

The model leaves out the following:

- timeouts, bad completions, FLR and ``rst_n`` (covered in the cycle model)
- the context cache, the upper-level cache, the leaf-line buffer and
  prefetch, which an invalidation clears together with the TLB entry
- the ring reads, so that commands appear at the invalidation unit when the
  driver posts them
- a walk's four levels, which are one table read
- split completions, so that a read has one MRd and one completion
- the MSI-X write after WAIT
- the timed quarantine, which is replaced by keeping a stale walk's tag until
  its completion has arrived and been dropped

2.3 Properties
--------------

The properties of the message model are listed below.

================================  ==============================================================
Property                          Check
================================  ==============================================================
Fence at the controller           No DMA TLP with a stale translation is accepted by the
                                  controller after WAIT is done.
Fence at the host                 No DMA write with a stale translation reaches memory, and no
                                  read data taken from memory with one reaches the engine,
                                  after the driver has seen the WAIT status.
One response                      The request gets exactly one AXI response.
Epoch counts                      A counted request is in the count of its own epoch.
Unexpected messages               Every rule checks the state of the unit that takes the
                                  message.
Deadlock                          A state with no enabled rule has finished all work.
Progress                          From every state, a state with all work finished can be
                                  reached (rumur liveness).
================================  ==============================================================

3 Cycle model
=============

3.1 Contents
------------

One rule firing is one clock cycle. The rule reads the registered state of
the block and writes its next state, so every stage sees the values of the
previous cycle. The block holds the following:

- two functions, with a queue per function in acceptance order
- two descriptors in one shared pool
- the two lookup stages and a two-entry miss buffer
- one walk and one TLB entry per function
- the epoch bit, both counts and the settle counter of function 0
- two DMA tags and two internal tags

Function 0 has a ring of INV, INV and WAIT.

The timing of the stages that read and write the epoch state is listed below.
Cycle ``s`` is the compare cycle of a lookup, ``w`` the cycle in which the
walker takes a table-read completion, and ``f`` the cycle in which the
invalidation unit flips the epoch.

=============================================================  ==================
Step                                                           Cycle
=============================================================  ==================
TLB compare, epoch sampled                                     ``s``
Select, result sent to the DMA requester                       ``s+1``
Descriptor written, count of the sampled epoch incremented     ``s+2``
Count visible to the invalidation unit                         ``s+3``
Walk delivery (TLB install, parked requests woken, sampled)    ``w+1``
Woken request counted                                          ``w+2``
Invalidation (TLB clear, walks in scope marked stale, flip)    ``f``
New epoch visible                                              ``f+1``
=============================================================  ==================

In each cycle the environment presents at most one of the following events:

- a new request of either function
- the next ring command
- a good or bad completion for a DMA tag
- a table-read completion carrying the PTE as it was at issue or as it is now
- an FLR of function 0
- ``rst_n``

A tick of the timeout clock and a transmit grant for one function's head may
come in the same cycle as any event. The link partner may return a completion
at any cycle until its late bound, or never.

The model scales time and sizes as listed below.

===================================  =====================  ==========
Item                                 Design                 Model
===================================  =====================  ==========
Completion timeout                   8 ticks                1 tick
Late completion bound after issue    16 ticks (2T)          2 ticks
Quarantine after issue               17 ticks               3 ticks
Functions                            1 to 64                2
Descriptors                          256                    2
DMA tags                             512                    2
Internal tags                        64 or 128              2
Miss-buffer entries                  16                     2
Walks                                8                      1 per function
Requests per scenario                unbounded              2
===================================  =====================  ==========

3.2 Omissions
-------------

The model leaves out the following:

- DMA writes, whose count rule is checked in the message model
- split reads, so that a request has one tag and one completion, and the
  reassembly buffer and its blocks
- pages other than one per function, prefetch and the caches other than the
  TLB
- invalidations of function 1 and a WAIT of function 1
- the early end of quarantine on a UR or CA completion
- the FLR sequence, which takes effect in one cycle
- the ring reads and the status write, so that WAIT done is the cycle in
  which the invalidation unit completes the command

The translation scheduler picks the lowest-numbered untranslated descriptor.
A scenario ends when the block is idle, and the model then starts again from
reset. A run with three requests per scenario exceeded 20 million states in
300 s and was cut to two. Two requests still reach every counterexample of
section 5.

3.3 Properties
--------------

The properties of the cycle model are listed below.

================================  ==============================================================
Property                          Check
================================  ==============================================================
Fence                             No TLP of function 0 with a stale translation is issued after
                                  WAIT is done.
Descriptor ownership              A lookup result, walk result or parked miss reaches only the
                                  request that started it, and only in the state that expects
                                  it.
Tag ownership                     A busy DMA tag is held by exactly the descriptor that issued
                                  it, and a busy internal tag by exactly one walk.
Tag reuse                         A tag is issued only when no completion for its last use can
                                  still arrive.
Data                              A completion is accepted only by the request that issued its
                                  tag, and a bad completion retires only its own request.
Order                             A function's responses leave in acceptance order, once each.
Epoch counts                      Each count equals the number of counted requests of its epoch.
Internal-tag isolation            A function that holds no internal tag finds one free.
Deadlock                          A state whose every successor is itself is idle (stuttering
                                  detection, with an idle block restarting).
================================  ==============================================================

Cover points confirm that the following races are reached:

- WAIT done
- a request held in the non-current epoch
- a miss in select while its walk delivers
- a head retired with its walk outstanding
- a possible late completion for a quarantined tag
- a reset quarantine with a table read still at the host
- a walk waiting while the other function holds a quarantined tag

4 Results
=========

The results of ``dv/murphi/run_models.sh`` with rumur v2025.02.02 on an
eight-thread x86-64 machine are listed below.

===============  ==========  ===========  ==========  ======  ======
Model            States      Rules fired  State bits  Time    Result
===============  ==========  ===========  ==========  ======  ======
``ebl_fence``    16,340      43,564       144         1 s     pass
``ebl_epoch``    1,751,461   13,992,458   230         35 s    pass
===============  ==========  ===========  ==========  ======  ======

Every cover point was hit. As a check of the deadlock detection, a copy of
the cycle model whose quarantine never ends was run and reported a deadlock
after five cycles.

5 Counterexamples
=================

Each counterexample below is reproduced by setting the named constant to the
value given. The traces are shortened to the steps that matter.

5.1 Result counted after the flip (message model)
-------------------------------------------------

With ``FIX_COUNT_AT_SAMPLE`` false, the DMA requester counts a translation
when the result reaches it. Fence at the controller fails after 10 steps.

1. The TLB is warm. A read of page P hits and samples epoch 0. The result is
   on its way to the requester and is in neither count.
2. INV(P) finds count 1 at zero and flips the epoch to 1.
3. INV(P) finds count 0 at zero and flips the epoch back to 0.
4. The requester takes the result and counts it in epoch 0, now current.
5. WAIT finds count 1 at zero and is done. The MRd with the old address is
   accepted.

The fix is that a request is counted from the step in which it samples the
epoch. The cycle model turns this into the settle rule of section 6.

5.2 Status write passes the read (message model)
------------------------------------------------

With ``FIX_READ_HOLD`` false, a read leaves its count when its MRd is
accepted. Fence at the host fails after 14 steps.

1. A read of page P hits, is counted in epoch 0, and its MRd is accepted.
   The read leaves the count.
2. INV(P), INV(P) and WAIT complete in turn, and the status write is
   accepted behind the MRd.
3. On the link the posted status write passes the non-posted MRd. The driver
   sees WAIT done.
4. The MRd then reads page P through the old mapping, and its data is
   returned to the engine.

5.3 Epoch flipped twice (message model)
---------------------------------------

With ``GUARD_FLIP`` false, an invalidation flips without checking the
non-current count. Fence at the controller fails after 10 steps. The trace is
the double flip of case R2 of the Eboli-HIF Design Review Record, section 2. A
read translated through P is held by credits, INV(P) and INV(P) flip the epoch
twice, and WAIT finds the old epoch's count empty.

5.4 Status write passes a DMA write (message model)
---------------------------------------------------

With ``STATUS_STRICT_ORDER`` false, the status write may carry relaxed
ordering. Fence at the host fails after 13 steps. A write through P is
accepted and leaves its count, INV(P), INV(P) and WAIT complete, the status
write passes the MWr on the link, and the MWr reaches memory after the driver
has seen WAIT done.

5.5 Count read before the increment lands (cycle model)
-------------------------------------------------------

With ``SETTLE_CYCLES`` at 0 or at 1, the fence fails in cycle 12.

1. In cycles 1 to 7, read A of function 0 misses, its walk returns version 0,
   and it is woken in epoch 0. Read B is accepted in cycle 7.
2. In cycle 8, A is counted in epoch 0. B enters the compare stage. The driver
   posts INV 1.
3. In cycle 9 (``f``), B compares, hits version 0 and samples epoch 0. INV 1
   runs in the same cycle and flips the epoch to 1. A is issued.
4. In cycle 10, A's completion takes A out of count 0. B's result reaches the
   requester.
5. In cycle 11 (``f+2``), INV 2 reads count 0, which is zero because B's
   increment is written in this cycle, and flips the epoch back to 0.
6. In cycle 12, WAIT reads count 1 as zero and is done. B issues with
   version 0.

With a settle of two cycles, INV 2 first reads count 0 in cycle 12, finds B
and waits for it. The full model passes with that value.

5.6 Install after clear (cycle model)
-------------------------------------

With ``FIX_CLEAR_WINS`` false, a walk install in the cycle of an invalidation
overwrites the clear. The fence fails in cycle 12.

1. In cycles 1 to 4, read A misses and parks. INV 1 runs and flips the epoch
   to 1.
2. In cycles 5 and 6, the walk reads the PTE at version 1. INV 2 is posted and
   the PTE moves to version 2.
3. In cycle 7, INV 2 clears the TLB entry and flips the epoch to 0, and the
   walk delivers version 1 in the same cycle. The install overwrites the
   clear. A is woken in epoch 1. Read B is accepted.
4. In cycle 9, B hits the stale entry and samples epoch 0, the current one.
5. In cycle 11, A completes and leaves count 1.
6. In cycle 12, WAIT finds count 1 zero and is done. B issues with version 1.

5.7 Walk result written into a reused descriptor (cycle model)
--------------------------------------------------------------

With ``FIX_CANCEL`` false, a head retired before its translation returns
leaves its lookup and miss-buffer entries in place. The shortest trace fails
in cycle 7 with the result reaching a retired descriptor.

1. In cycles 1 to 5, read A of function 0 misses, parks and its walk issues a
   table read.
2. In cycle 6, the table read completes, and a tick brings A to its timeout.
3. In cycle 7, the head timeout retires A, and the walk wakes A's miss-buffer
   entry in the same cycle.

With that error suppressed, the model fails in cycle 8 with case S2 of the
Eboli-HIF Design Review Record, section 3.

1. In cycles 1 to 4, read A misses and parks, and a tick brings it to its
   timeout.
2. In cycle 5, the head timeout retires A. The walk issues its table read.
3. In cycle 6, A's SLVERR leaves and its descriptor is freed. A tick brings the
   table-read tag to its own timeout, one tick after A's.
4. In cycle 7, read B takes the same descriptor. The table-read tag times out.
5. In cycle 8, the walk delivers its result (a fault here, a translation when
   the table read completes instead) to A's miss-buffer entry, which names
   B's descriptor.

5.8 Internal tags exhausted by one function (cycle model)
---------------------------------------------------------

With ``FIX_INT_CAP`` false, only active walks are limited. Internal-tag
isolation fails in cycle 8.

1. In cycles 1 to 5, read A of function 0 misses, and its walk takes internal
   tag 0. Read B of function 1 is accepted.
2. In cycle 6, INV 1 marks the walk stale.
3. In cycle 7, the stale walk quarantines tag 0 and restarts. B misses.
4. In cycle 8, function 0 takes tag 1. Function 1 holds no tag and none is free
   until tag 0's quarantine ends, which is later than B's timeout.

5.9 Tags free after rst_n (cycle model)
---------------------------------------

With ``FIX_RESET_QUAR`` false, every tag is free after reset. Tag reuse fails
in cycle 11.

1. In cycles 1 to 5, read A misses, and its walk issues a table read on
   internal tag 0.
2. In cycle 6, ``rst_n`` is asserted while the table read is still at the host.
3. In cycles 7 to 10, read B is accepted, misses and starts a walk.
4. In cycle 11, the walk issues its table read on tag 0 while the old
   completion can still arrive. That completion would be taken as the new
   walk's table line.

6 Rules for the specification
=============================

The models pass with the rules below. Cycles are named as in section 3.1.

1. A request samples its function's registered epoch in the cycle its TLB
   entries are compared (``s``) or in the walk-delivery cycle that wakes it
   (``w+1``). A request that samples in the cycle of a flip belongs to the
   old epoch.
2. The DMA requester increments the count of the sampled epoch in cycle
   ``s+2`` or ``w+2``. A request retired before that cycle is never counted.
3. After a flip in cycle ``f``, the invalidation unit reads no non-current
   count in cycles ``f+1`` and ``f+2``. The first INV or WAIT decision after a
   flip is made in cycle ``f+3`` or later. If the distance from sampling to a
   visible increment changes, the settle length is that distance minus one.
4. An invalidation flips the epoch only when the non-current count is zero,
   and WAIT completes only when it is zero.
5. A DMA write leaves its count when the controller accepts its last MWr. A
   DMA read leaves its count when its last completion has been taken, or when
   it is retired by timeout, bad completion or FLR. A read retired early can
   still execute at the host after WAIT, but its tag is quarantined, so none
   of its data reaches an engine.
6. The WAIT status write is sent with the Relaxed Ordering and ID-Based
   Ordering attributes clear.
7. When an invalidation clears a TLB entry in the cycle in which a walk
   delivery would install a matching entry, the entry ends invalid. Requests
   woken by that delivery still take its result and sample the old epoch, so
   WAIT waits for them.
8. A miss in the select stage in the delivery cycle of a walk for the same
   page takes that walk's result and samples the epoch in that cycle.
9. When a request is retired before its translation has reached its
   descriptor (head timeout or FLR), its compare-stage, select-stage and
   miss-buffer entries are cancelled in the same cycle. The walk itself
   continues and wakes no cancelled entry. The descriptor is freed only after
   the request's response has left.
10. A function may take an internal tag only if the free internal tags left
    after taking it are at least the number of other enabled functions that
    hold none. A quarantined tag counts as held by the function that issued
    it until its quarantine ends. The internal pool therefore has at least
    ``NUM_VFS + 1`` tags. In the cycle model a stale walk quarantines its
    tag and, when its function may take no further tag, restarts only when
    that quarantine ends. The design instead keeps a stale walk's tag until its
    terminating completion and frees it without quarantine (Eboli-HIF Host
    Interface Specification, section 11.3).
11. After ``rst_n``, every DMA tag and internal tag starts in quarantine,
    because the programmed timeout is lost at reset. The model ends it after
    its scaled quarantine. The design times it with the value written after
    the reset (Eboli-HIF Host Interface Specification, section 9). Until
    then ARREADY, AWREADY and the read- and write-available outputs are low,
    and no walk or ring read is issued.
12. A tag is issued only when no completion for its last use can still
    arrive, that is after all of its data was taken or after its quarantine
    ended.

7 Tests derived from counterexamples
====================================

Each counterexample has a directed top-level case, given below with the test
of ``dv/tests/tests.txt`` that runs it.

- Flip in the lookup (5.1, 5.5). A read of a cached page is queued with its
  MRd held by credits. INV, INV and WAIT for that page are posted so that the
  first INV executes in each of the cycles from ``s-2`` to ``s+3`` around the
  read's compare cycle, one run per offset. The WAIT status must be written
  only after the read's completion, and no MRd with the old address may leave
  after the status write. ``test_cex_flip_lookup`` runs this case. It varies
  the delay from the command-ring read to the read's AR and measures, at the
  ports, the gap from that AR to the ring completion. An invalidation in cycle
  ``s-1`` makes the read miss, so offset 0 is the smallest gap at which the
  read still uses the old frame. The runs cover ``s-4`` to ``s+5``, two
  cycles past the window on each side. A read that missed uses the new frame,
  and its order against the status write is then not checked.
- Status write behind a read (5.2). A translated read's MRd is accepted, INV,
  INV and WAIT of its page follow, and the root-complex model holds the read's
  completion while it takes the later posted status write at once. The
  completion latency is swept from 48 to 3500 cycles, so that in most runs the
  first INV executes while the read is outstanding. The status write must not
  be sent before the read's last completion has been taken, and CMD_HEAD must
  not pass the second INV while no completion of the read has arrived.
  ``test_cex_status_behind_read`` runs this case.
- Double flip with a held DMA (5.3). A request through page P is held by
  credits while INV(P), INV(P) and WAIT are executed. WAIT must complete only
  after the request has completed. ``test_fence_inv_inv_wait`` runs this case
  with a held DMA write.
- Status write after a DMA write (5.4). A DMA write of four MWrs through page
  P is followed by INV(P) and WAIT. Posted credits admit one MWr at a time and
  return slowly, and the doorbell is swept across the write, so that in most
  runs the INV executes between its MWrs. The status write must have RO and
  IDO clear and must leave after the write's last MWr, and CMD_HEAD must not
  pass the WAIT while an MWr is unsent. The root-complex model does not
  reorder posted writes, so the test checks from the transmit log that PCIe
  ordering lets the status write pass none of the write's MWrs.
  ``test_cex_status_after_write`` runs this case.
- Invalidation at walk delivery (5.6). INV(P) is timed to execute in the
  delivery cycle of a walk for P, then a second read of P follows, with the
  walk's table read returning the old PTE. The second read must miss and walk
  again, and no TLP may use the old address after WAIT.
  ``test_cex_clear_at_delivery`` runs this case. The root-complex model holds
  the leaf-line read and returns it at a varied delay after the command-ring
  read, and the gap from the leaf-line completion to the ring completion is
  measured at the receive port. An invalidation before delivery restarts the
  walk, so offset 0 is the smallest gap at which the first read uses the old
  frame. The runs cover ``w-2`` to ``w+4``. The second read must use the new
  frame in every run. When the first read used the old frame, the second
  read must also fetch the leaf line again and the WAIT status must follow
  the first read's completion.
- Timeout of a parked lookup (5.7). A read of one VF misses and the host holds
  its table read past the read's deadline but within 2T. Another VF's write
  is accepted into the freed descriptor. Runs place the table-read completion
  in the cycle of the head timeout and after the reuse. The read must get
  SLVERR, the write must go to its own translated address, and the late
  table-read completion must be dropped and logged as unexpected.
  ``test_head_timeout_walk`` runs this case.
- Internal tag reserve (5.8). One VF's walks are made stale by a stream of
  invalidations and its table reads are answered UR or not at all, while a
  second VF misses the TLB with good tables. The second VF's walk must always
  find an internal tag, and its requests must complete OKAY within their
  deadline. ``test_int_tag_cap`` runs this case with the table reads
  answered UR or dropped, without the stream of invalidations.
- Tag quarantine after reset (5.9). A read and a walk are outstanding when
  ``rst_n`` is pulsed, and the host returns both old completions within 2T
  after reset. AXI address ready must stay low until the reset quarantine
  ends, both old completions must be dropped as unexpected, and the first
  request after the quarantine must complete with the right data.
  ``test_reset_late_cpl`` runs this case.
