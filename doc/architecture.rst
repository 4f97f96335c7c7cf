.. ===========================================================================
.. architecture.rst : microarchitecture of the Eboli-HIF block
.. ===========================================================================

=====================================
Eboli-HIF Microarchitecture
=====================================

1 Structure
===========

The block is one clock domain (``clk``, 1.876 ns) with one synchronous
active-low reset. It consists of twelve units and a shared library. Each unit
is one folder of ``rtl/`` whose top module carries the unit's name, and each
has a checker module ``<unit>_chk`` in the same folder that is bound to the
unit top. The checkers are listed in ``rtl/ebl_hif_chk.f`` and are not
synthesized. Units connect through SystemVerilog interfaces with modports
(``rtl/if``), and the top module ``ebl_hif`` has flat ports only. The external
behaviour is given in the Eboli-HIF Host Interface Specification, and the
contracts of the internal interfaces in the Eboli-HIF Unit Interfaces
document.

The units are listed below with their submodules.

=============================  =================  ==============================================================
Unit                           Module             Submodules
=============================  =================  ==============================================================
Receive parser and checker     ``ebl_rx_parser``  ``ebl_rx_hdr_check`` (two), ``ebl_rx_pair_queue`` (two)
Function and BAR manager       ``ebl_func_mgr``   none
MMIO target and doorbells      ``ebl_mmio``       ``ebl_mmio_queue``, ``ebl_mmio_reg``, ``ebl_mmio_regbus``,
                                                  ``ebl_mmio_cpl``, ``ebl_mmio_win``, ``ebl_mmio_axi``,
                                                  ``ebl_mmio_db``, ``ebl_mmio_lists``
MSI-X unit                     ``ebl_msix``       none
Error logger                   ``ebl_err_log``    none
DMA requester and tag manager  ``ebl_dma_req``    ``ebl_dma_regs``, ``ebl_dma_axi``, ``ebl_dma_front``,
                                                  ``ebl_dma_xsched``, ``ebl_dma_desc``, ``ebl_dma_tags``,
                                                  ``ebl_dma_itags``, ``ebl_dma_rd_path``, ``ebl_dma_blk``,
                                                  ``ebl_dma_rd``, ``ebl_dma_rd_split``, ``ebl_dma_rd_issue``,
                                                  ``ebl_dma_wr_path``, ``ebl_dma_wbuf``, ``ebl_dma_wr``,
                                                  ``ebl_dma_fence``, ``ebl_dma_pkg``
Completion reassembly buffer   ``ebl_cpl_buf``    ``ebl_cpl_buf_check``, ``ebl_cpl_buf_align``,
                                                  ``ebl_cpl_buf_tags``, ``ebl_cpl_buf_bank``,
                                                  ``ebl_cpl_buf_order``, ``ebl_cpl_buf_drain``,
                                                  ``ebl_cpl_buf_icpl``
TLB                            ``ebl_tlb``        ``ebl_tlb_array``, ``ebl_tlb_plru``, ``ebl_tlb_miss``
Context cache                  ``ebl_ctx_cache``  none
Table walker                   ``ebl_walker``     ``ebl_walker_regs``, ``ebl_walker_slots``,
                                                  ``ebl_walker_slot_update``,
                                                  ``ebl_walker_pasid_line``, ``ebl_walker_check``,
                                                  ``ebl_walker_upper``, ``ebl_walker_leaf``,
                                                  ``ebl_walker_prefetch``, ``ebl_walker_reader``,
                                                  ``ebl_walker_entry``, ``ebl_walker_neighbour``,
                                                  ``ebl_walker_answer``, ``ebl_walker_pkg``
Invalidation and fault unit    ``ebl_inval``      ``ebl_inval_regs``, ``ebl_inval_fetch``, ``ebl_inval_exec``,
                                                  ``ebl_inval_fault``, ``ebl_inval_txwr``
Transmit arbiter and packer    ``ebl_tx_arb``     ``ebl_tx_sources``, ``ebl_tx_drr``, ``ebl_tx_credit``,
                                                  ``ebl_tx_packer``, ``ebl_tx_beat``
=============================  =================  ==============================================================

The library (``rtl/lib``) holds the modules below. Every FIFO and every round
robin named in this document is one of these, and arrays that are not in a
RAM wrapper are flops.

* the RAM wrappers ``ebl_ram_1rw`` and ``ebl_ram_1r1w``
* a show-ahead FIFO ``ebl_sync_fifo``
* a round-robin arbiter ``ebl_rr_arb``, whose pointer moves past the winner
  when ``advance`` is high
* a two-level find-first ``ebl_ffs2``, in which the lowest index wins
* ``ebl_fill_slots``, used by the context cache and the upper-level cache,
  which picks the slot of a cache install (the same key, else the lowest
  free slot, else a rotating victim) and keeps the valid bits, an install
  winning over a drop of the same slot

Two checker files are kept in the library as well and are listed with the
checkers. ``ebl_itag_hold_chk`` tracks the internal tags a user holds from
grant to answer or drop and is instantiated by ``ebl_walker_chk`` and
``ebl_inval_chk``. ``ebl_lib_chk`` holds functions that several checkers call.

1.1 Register bus
----------------

The MMIO target owns the register bus and sends each 32-bit register access to
the unit that ``ebl_pkg::reg_owner`` names. Each unit takes writes on its
own ``ebl_reg_if`` at one a cycle and answers each access (Eboli-HIF Unit
Interfaces, section 4), and offsets that no unit owns are answered by the
target. The owners are listed below. PF global registers are
decoded only for function 0.

=========================  ======================================  ===============
BAR0 offsets               Registers                               Owner
=========================  ======================================  ===============
0x000 to 0x00F             FUNC_ID                                 ``ebl_mmio``
0x010 to 0x03F             ERR_STATUS to ERR_HDR3                  ``ebl_err_log``
0x040 to 0x0FF             DMA_STATUS                              ``ebl_dma_req``
0x100 to 0x1FF             PASID_BASE_LO to PASID_SIZE             ``ebl_walker``
0x200 to 0x3FF             CMD_* and FLT_*                         ``ebl_inval``
0x800                      CPL_TIMEOUT (PF)                        ``ebl_dma_req``
0x804                      GLOBAL_STATUS (PF)                      ``ebl_mmio``
0x808                      WIN_TIMEOUT (PF)                        ``ebl_mmio``
0x900 to 0x9FF             DRR_WEIGHT (PF)                         ``ebl_tx_arb``
0xA00 to 0xDFF             TAG, BLK, DESC and WLINE quotas (PF)    ``ebl_dma_req``
0x1000 to 0x10FF           MSI-X table                             ``ebl_msix``
0x1800 to 0x1807           MSI-X pending bits                      ``ebl_msix``
=========================  ======================================  ===============

1.2 Function reset
------------------

The function manager raises ``quiesce[f]`` on ``flr_req[f]`` and, for every
function, in the cycle that the link goes down. Ten units return an
acknowledge row (``ACK_MMIO`` to ``ACK_TX``). The manager looks at the rows
from the second cycle of quiesce on, so that a row left over from the previous
reset is not taken. When every row is set and no host request of the
function taken on the receive port is still in flight, it drops
``quiesce[f]`` and pulses ``flr_done[f]`` in the same cycle. A request that
arrives during a reset joins it. Most per-function flags and counters are cleared in one cycle, and the
larger arrays are swept. The TLB, the context cache and the walker each clear
one quiesced function a cycle. The tag manager sweeps one function a cycle in
turn for as long as it stays quiesced, so a tag handed off during the reset is
still caught. The MSI-X unit overwrites the function's 16 table entries.

2 Datapaths
===========

2.1 Host requests
-----------------

The parser splits each receive beat into at most two TLPs and checks every
header field. At the end of each TLP it pushes at most one request or sends
one error event. Requests pass the function manager, which decodes the BAR and
offset, and reach the MMIO target. The target keeps the posted requests of
each function in their own list and the non-posted requests of each function
in a second list of their own. Non-posted requests of a function are taken in
order and never pass an older posted request of their function, and the lists
of different functions are served in any order. Register accesses go over the register bus,
window writes to the AXI4 master, doorbell writes to the coalescing store, and
window reads to their function's own queue, from which up to eight are sent
on the master at a time.

Completions do not enter the round robin of the transmit arbiter. The beat
packer places a completion at the next TLP boundary ahead of queued request
segments.

2.2 DMA reads
-------------

An AR is accepted with a descriptor, a read slot and a link at the tail of its
ID's order list in the buffer. The translation scheduler picks functions round
robin and sends one lookup a cycle to the TLB. The read engine takes the head
read of a function once it is translated, reserves tags and 64-byte blocks for
the whole burst, writes the static context of each tag and hands each memory
read to its function's issue list. Reads leave on the function's grants.
Completions arrive on two lanes and pass one ordered tag pipeline together
with the retire lane. Their payload is realigned to address-aligned 64-byte
blocks and written to eight single-port banks. A slot whose chunks are all
complete or retired, and that is the head of its ID's list, joins the drain,
which reads two blocks a cycle and returns the burst on R.

2.3 DMA writes
--------------

An AW is accepted with the write lines of its whole burst reserved. W beats
are checked and stored in 128-byte lines. The head write of a function is
split into memory writes of at most MPS bytes once it is translated and its
last beat is stored. The packer rotates the address-aligned lines into TLP
order. The B response follows the controller's acceptance of the last memory
write, and B responses leave in the order in which writes finish.

2.4 Translation
---------------

The TLB holds its entries in flops. All entries are compared in the first
cycle, and the hit is selected and the pseudo-LRU tree updated in the second.
Misses park in a 16-entry miss buffer, and a miss joins a walk already issued
for the same page. The walker runs eight demand walks and sixteen prefetches.
A walk looks up the leaf-line buffer and the upper-level cache, reads the
context cache for the PASID-table entry, and reads one aligned 64-byte line
per table level through an internal tag. When a demand walk uses a leaf line,
the demanded translation goes to the TLB first and the line's other good
leaves follow one per cycle, so a sequential stream misses the TLB once per
line. Two demanded leaf lines in a row start a prefetch of up to four lines
ahead.

2.5 Invalidation
----------------

The invalidation unit reads command lines round robin across functions on
internal tags and executes one command a cycle at most. Each invalidation is
broadcast in one cycle to the TLB, the context cache, the walker and the DMA
requester, and toggles the function's epoch bit. A WAIT is held until the DMA
requester reports that no request translated under the old epoch is in
flight. Fault reports from the DMA requester are queued per function and
written to the fault ring once the function's earlier writes have retired.

3 Units
=======

3.1 Receive parser
------------------

The parser has three registered stages. The input stage registers the beat.
The check stage decodes the header of each start segment in
``ebl_rx_hdr_check``, splits straddled TLPs (segment 0 continues the open TLP
or starts one, segment 1 continues segment 0 or starts one) and compares the
piece count and last DW with the length. The route stage drives the two
completion lanes and pushes requests and events. A refused completion lane
holds both stages and lowers ``rx_ready``.

A completion whose header fails is dropped whole. One whose payload does not
match its header is passed on and marked ``malformed`` on its last piece.
The length of a completion is checked against the MPS of the function whose
requester ID it carries, or the PF's, and its errors are logged against that
function. The lowest-numbered function wins where several carry the ID. The
header check compares the length with all six MPS sizes while the ID is
looked up, and the looked-up code then selects one result, because the code
arrives late. Requests are checked against the MPS of ``rx_func``. A TLP left
open when the link goes down is closed, because the controller abandons it.

Requests go to ``u_req_queue``, an ``ebl_rx_pair_queue`` of two FIFO banks
written and read in turn, so that two entries can be pushed in one cycle.
Beats are taken while the request queue can hold every entry that may still
arrive (three beats of two segments). Error events are not queued here. Each
segment has its own registered event port (``err0``, ``err1``) to the error
logger, which takes an event every cycle on each, so a flood of malformed TLPs
at two a beat never lowers ``rx_ready``. The parser counts the non-posted TLPs
it holds and lowers ``rx_np_ready`` at four, which bounds them at nine because
the controller may send four more and two reach the count late.

The checker ``ebl_rx_parser_chk`` asserts the following:

* a TLP starts only between TLPs in either segment
* a completion is checked against the MPS of its requester ID's function
* a TLP left open is closed while the link is down
* the completion lanes and the host request port hold while refused
* a refused lane stalls the parser and lowers ``rx_ready``
* only request room and a refused lane lower ``rx_ready``
* every event reaches its port in the next cycle
* the request queue is not pushed beyond its capacity
* nothing is pushed while the route stage is held
* the non-posted count stays within its bound

3.2 Function and BAR manager
----------------------------

The manager registers the ``cfg_*`` inputs and ``link_up``, sequences function
resets (section 1.2) and decodes each host request into a region and offset in
one request register. BAR0 offsets up to 0x0FFF are registers, up to 0x1FFF
MSI-X, and the rest the GPU window. BAR2 offsets up to 0x03F are doorbells. A
function above ``NUM_VFS`` or a quiesced function gets ``REGION_NONE``.

A seven-bit count per function holds the host requests in flight. It rises for
each TLP other than a completion that the parser takes on the receive port
and falls when the parser drops one or the MMIO target serves or drops one, up
to two of each a cycle. A function reset ends only at a count of zero and in
a cycle in which the parser takes no request of the function, so a
request taken before the reset and held in the parser's queue is dropped by
the target as a request of a quiesced function before ``flr_done``.

The checker ``ebl_func_mgr_chk`` asserts the following:

* quiesce rises only on a request or a link loss
* quiesce falls only together with ``flr_done``
* ``flr_done`` is a one-cycle pulse after quiesce
* no request of the function is in flight when ``flr_done`` pulses
* the count in flight stays below 64
* the request register holds while refused
* an unknown function is decoded as ``REGION_NONE``

3.3 MMIO target
---------------

``ebl_mmio_queue`` keeps the posted requests in a store of 16 entries in flops,
linked into one list per function and one for function numbers above the
build. A function holds at most four entries. The store and its links are
``ebl_mmio_lists``, which the queue also uses for the non-posted requests. Each entry has a flag that marks
the head of its list and a link to the next entry of the list. The list
numbers of free entries are not reset, so every array indexed by a list
number (counts, tails, drop modes and marks) is read through a copy padded
with zeros to a power of two entries. No read can then pass the end of an
array, and synthesis has no undefined value to choose. A request of a
function at its cap waits at the input while the head of its list drains, and
every request waits while the store is full. If the head is a window write
without room for another write on the master, the waiting request is dropped
after 256 cycles and the function enters a drop mode. Every further posted
request that finds it at its cap behind such a write is then dropped at once,
until its list is empty. A drop sets the function's write timeout event flag
in ``ebl_mmio_axi``, so it is logged as WIN_WR_TIMEOUT with a header of zeros.

Non-posted requests go into a second store of 16 entries in flops, linked into
lists in the same way but with no cap per function. Each entry keeps a mask of
the posted entries of its function that were stored when it arrived, and a
bit is cleared when that entry leaves, so a list head waits exactly for the
older posted requests of its function. ``hreq.np_ready`` is registered
and falls while fewer than eleven non-posted entries are free, to cover the
nine the parser may hold and the manager's register.

Every non-posted entry has a nine-bit age that restarts at its arrival and
counts while the entry heads its list, its mask is not clear and
``hreq.np_ready`` is low. At the edge where an age reaches 256 the list's
mark is set, one flop per list, and it is cleared by a pop of the list that
is not an answer or by the function's quiesce flag. The pick stage sees the
mark through a registered copy in each entry, so no lookup by list lies on
the pick path. A marked entry that heads its list with its mask not clear is
a non-posted candidate, and the dispatch stage checks the mark of the head's
function and a free completion stage before it answers the entry CA, or UR
for an unsupported type or an unmapped offset, without performing it. The
entry behind a held answer is not a candidate, because the completion stage
is busy in the cycle after an answer, so a marked function gets one answer
every second cycle.

The dispatcher in ``ebl_mmio`` has a pick stage and a dispatch stage. The
pick stage decides for each list head in every cycle whether it can leave,
from its region and kind and from the room, doorbell and register write
stages it needs. A round robin over the 16 posted entries picks one such
head, and a second round robin does the same over the non-posted entries, so
a head that cannot leave holds back only its own function. One entry is
picked a cycle, posted and non-posted in turn when both can go. The picked
entry and its index are registered, and the entry stays in its list until
the dispatch stage acts on it, so the ordering of the lists is unchanged.

The dispatch stage checks the registered entry again with the state of its
own cycle and acts on it only if it heads its list and can still leave.
Otherwise it stays in its list and is picked again later. The held entry is
masked from the pick stage. The entry behind it in its list is a candidate
of the pick stage as well, so that one function can still dispatch one
request a cycle. A doorbell write goes to ``ebl_mmio_db`` and its second DW
in the next cycle, and a window write to the AXI master. A window read waits
while a second doorbell DW is stored, so that it marks that doorbell.

``ebl_mmio_reg`` holds one register write job and one register read job. The
write job splits a write into its DWs and loads each DW for a unit into one
request register as soon as the register is free or taken, so writes go to
one unit at one a cycle and never wait for their answers. Units answer a
write in the cycle after they take it (Eboli-HIF Unit Interfaces, section 4),
so the answers of writes arrive in the order taken, and one answer stage
holds the function and header of the DW taken in the previous cycle. The
last DW of a write on the bus carries the write's local errors and the
answer of its first DW. A DW that its unit answers with ``rsp_err``, or a DW
at an offset that no unit owns, logs one UNMAPPED_WR for the write. These
events go before every other source of the error stage, and a write with no
DW for a unit logs its event only after the writes before it have been
answered, so events keep the order of writes. The pick stage of
``ebl_mmio`` sees the job as free while the first DW of a two-DW write
leaves, and as busy while a two-DW register write is held for dispatch, so
64-bit writes also leave one DW a cycle. The read job starts when no write
is in the job, in the request register or in the answer stage, and no
write is taken while it runs. It reads its DWs one at a time and hands its
completion to ``ebl_mmio_cpl`` ahead of the dispatcher. A finished read takes
the completion stage and the error event register together, with or without
an error of its own, so in that cycle every request that would send a
completion or log an event stays in its list. ``ebl_mmio_regbus``
fans the bus out to the six unit ports. The MMIO target's own registers are
FUNC_ID, GLOBAL_STATUS and WIN_TIMEOUT. ``ebl_mmio_cpl`` holds the completion
stage, which takes one completion a cycle, and the error event register.

A window read leaves the non-posted store in one cycle. If both read IDs of
its function are held, the function's own queue is full or the function has
given-up writes, the dispatcher answers it CA at once. Otherwise it is pushed
into ``ebl_mmio_win``, which holds the function's own queue of two entries in
a 1R1W RAM addressed by function and entry, with the counts and ring indices
in flops. Each function has two read IDs, each free, busy while a tracking
slot uses it, or held after its read timed out or its function was reset. A
function is eligible when the entry at the head of its own queue is ready and
an ID is free, or when both IDs are held or the entry has failed. Eligibility
is registered. A round robin over the functions picks one. The next cycle
reads the picked function's state again, takes a free slot and an ID and reads
the queue entry, and the cycle after that fills the slot and pushes the AR
into an eight-entry FIFO. A function with both IDs held, or a failed entry,
gets a slot without an ID, which is finished at once as failed. One pick is
made every three cycles.

The eight tracking slots are flops with the states ``SLOT_FREE``,
``SLOT_FILL``, ``SLOT_WAIT`` and ``SLOT_DONE``. The R channel is always ready
and is registered, and a response is matched against the IDs of the waiting
slots. Each slot stores a deadline, a free-running cycle count plus
WIN_TIMEOUT taken when it takes its ID, and a registered compare with the
count finishes a waiting slot as failed exactly WIN_TIMEOUT cycles later and
holds its ID. A response whose ID is held frees the ID and is dropped. A
function reset flushes the function's own queue and frees its slots without
completions, and the IDs of its unanswered reads are held. Finished slots are
moved in turn into an output register that feeds the completion stage.

``ebl_mmio_axi`` counts per function, in seven bits that wrap, the writes
issued, the B responses, the doorbells taken for forwarding and the forwards
issued or dropped. Each own-queue entry carries its write fence in flops: a
mark flag, a forward flag, a wait flag, a recorded count and a fail flag.
When a read is pushed, ``ebl_mmio_db`` marks the function's live doorbells.
The entry waits until none of them is marked, which is when the last is taken
for forwarding, and records the count of doorbells taken. It then waits until
that many forwards have been issued, records the count of writes issued and
waits until the B count reaches it. A window write may be issued ahead of a
doorbell forward taken before it, so the issue count is only recorded once
the forwards have left. B responses of a function return in issue order, so
the B count reaching the recorded count means that every earlier window write
and every forward the read waits for is answered. The wait flag is cleared
then and not looked at again, because the counts run on. Posted requests are
never held for a read, so a stream of them cannot stall the posted lists, and
it cannot keep a read waiting either, because the counts are recorded once.

``ebl_mmio_axi`` issues window writes and forwarded doorbells on AW and W
through FIFOs of two entries, alternating between the two sources when both
wait. All writes of a function use ID ``{f, 0}``. Three counts per function
track the writes. ``pend`` holds doorbells taken and not yet issued, ``live``
writes issued and waiting for B, and ``late`` writes given up at a timeout.
A B response of the function answers a late write first, since late writes
are older. A function has at most ``WIN_WR_LIMIT`` (16) writes in ``live``,
``pend`` and the take stage of ``ebl_mmio_db``. A doorbell is picked only while
the sum is below the limit, so a forward at the output always fits. A window
write needs one more free place while a doorbell of its function waits to be
picked, so that a pick and a window write of the same cycle never exceed the
limit. The dispatcher reads the room flag of each function to decide whether
a window write at a list head can leave.

A tick every WIN_TIMEOUT/8 cycles drives a four-bit age per function, which is
cleared while the function has no live write and at each B of a live write.
At nine ticks every live write is moved to ``late`` and the function's entries
in the window read queue are failed. Nothing of the function is issued while
``late`` is not zero, because its B would be taken for a late one. Window
writes are then dropped by the dispatcher with a WIN_WR_TIMEOUT event,
doorbells are dropped at the head of the forwarded doorbells without using a
channel slot, and window reads are refused. A timeout sets one pending event
flag per function. A round robin moves a flag into an event register, and
``ebl_mmio_cpl`` sends it when no other source has an event in that cycle. A
function reset waits for ``pend`` and ``live`` but not for ``late``.

``ebl_mmio_db`` stores each doorbell value in a 1R1W RAM and keeps a ``live``
and a ``queued`` bit per doorbell in flops. Each function has a ring of 16
doorbell indices in a second 1R1W RAM, addressed by function and entry, with
its pointers in flops. A doorbell is queued at most once, so a burst of writes
to one doorbell is forwarded as its latest value and a ring never overflows.
A round robin over the functions with a queued doorbell and room for its
write picks one ring, and the forwarding pipeline pops its index, reads the
value and pushes it into a four-entry output FIFO. A function without room is
not picked, so it holds back no other function's forwards. A store to
the doorbell being taken in the same cycle queues it again.

The reset acknowledge of a function waits for its posted entries, its
non-posted entries, its writes in the write job or on the bus, its open
writes on the master, its live doorbells, its window reads and its
completion.

The checker ``ebl_mmio_chk`` asserts the following:

* the ports are not ready in reset
* the completion and AXI channels hold while refused
* one register bus is used at a time
* every unit bus keeps the rules of the register bus, in ``ebl_reg_bus_chk``
* no event carries ``ERR_NONE`` and one source loads the error stage a cycle
* the dispatcher loads no completion and no event while a finished register
  read takes the completion stage, and every event offered to the stage is
  loaded
* one completion is loaded a cycle, from the register read, the dispatcher
  or the window reads, and only into a free stage
* the event of a write answer and that of a write with no DW on the bus
  never meet in one cycle
* a doorbell write is never stored beside the second DW of another
* each doorbell ring holds at most 16 entries, and a ring is picked only with
  room for the write or while its function is quiesced
* the acknowledge follows quiesce
* a quiesced function keeps no live doorbell
* at most one entry is picked and one request dispatched a cycle, and a
  dispatched request leaves
* only an entry that can leave is picked, either a list head or the entry
  behind the held one, and a held entry is never picked again
* the held entry is one-hot in its store, and only a held entry that heads
  its list is dispatched
* each function has at most one head, in the posted and in the non-posted
  lists
* a head that cannot leave is a window write without room and is not picked
* a window write of a function with given-up writes is dropped with its event
* only posted requests are dropped on arrival
* a non-posted age restarts at arrival, grows only while its entry heads its
  list behind an older posted request with the store crowded, and stops at 256
* a mark is set only after an age of 256 in its list and is cleared exactly by
  a pop that is not an answer or by the quiesce flag
* an answer takes the oldest waiting entry of a marked function, alone in its
  cycle, pops it once and loads one completion, CA for a read

The checker ``ebl_mmio_axi_chk`` asserts the following:

* a window write waits only for the channels, the doorbell turn or its own
  function's limit
* nothing is issued for a function with given-up writes
* every B belongs to a live or late write
* the live and late counts stay within the limit, and so does the sum of
  the live and pending counts
* a forward at the output of the doorbell pipeline always fits within its
  function's limit
* a function whose age reaches nine ticks with live writes gives them up and
  queues its event

The checker ``ebl_mmio_win_chk`` asserts the following:

* the busy IDs are exactly the slots that track a read, so at most eight reads
  are tracked and at most two per function
* no ID is both busy and held
* an ID is taken only when it is neither
* a read is issued only when its function's writes and doorbells were answered
  and none of them timed out
* a read's wait ends only once the B count has reached its recorded count,
  which is never beyond the writes issued
* a timeout fails every queued read of the function
* a function's own queue holds at most two entries and is flushed by a reset
* a refused function is not pushed
* every R response has a busy or held ID
* the AR FIFO is never pushed full
* the AR channel and the output register hold while refused

3.4 MSI-X unit
--------------

Address and data of each vector are kept in a 96-bit entry of a one-read
one-write table RAM. The vector mask bits are kept in flops because every function's
lowest unmasked pending vector is searched each cycle, and they are set on
reset of the function. After ``rst_n`` the whole table is cleared and the
unit shows no ready and no request until the sweep is done. A function reset
clears the function's 16 entries. The ready outputs are also gated with
``rst_n``, because their registers keep their old value in the first cycle of
reset.

Each pending vector is in one of three sets per function. New requests from
the interrupt port and from the invalidation unit join ``waiting`` when it is
empty, with the function's count of accepted writes as its record, and
``next`` otherwise, whose record then moves up to the new count. When the
function's retired writes reach the record, ``waiting`` moves to
``eligible`` and ``next`` takes its place. A stream of requests therefore
never holds back an older one. A request of a vector that is already pending
first takes the vector out of its set, and ``next`` moves up if that empties
``waiting``, so the vector still has one message, which waits for the writes
accepted before the later request. The transmit source is ready for a
function with MSI-X enabled, not masked, BME set and an unmasked eligible
vector.

A grant picks the lowest unmasked eligible vector and takes it out of
``eligible``, so a request of that vector taken after the grant raises a
second message. The table is read in the cycle after the grant, with priority
over register accesses, and the message is pushed into a four-entry FIFO one
cycle later. The payload line repeats the data DW at every DW position.

Register accesses pass a fetch stage and, for the address and data DWs of an
entry, a merge stage. A write is answered in the cycle after it is taken,
with ``rsp_err`` decoded from the function and offset. A vector control write
sets its mask bit in the fetch stage. An entry access reads its entry in the
fetch stage, and the merge stage merges the write's bytes into the word read
and writes it back, so writes to the table are taken one a cycle and applied
in order. A read of the table, whether by the merge stage, a register read or
a message, takes the entry written in its own cycle from a register of the
last table write, because the RAM returns the old word there. An entry access
that meets a grant in the fetch stage waits one cycle, and ready is low then,
unless the merge stage is writing the same entry. The arbiter never grants
the unit in two consecutive cycles, so this costs at most one cycle in two.
The sweep uses the write port when no write-back does. When a write-back has
refused it, ready is held low for one cycle, so a sweep waits at most three
cycles for each entry. A read keeps ready low until it is answered, from the
fetch stage for the pending bits and the vector control, and from the merge
stage for an entry DW.

The checker ``ebl_msix_chk`` asserts the following:

* a grant hits a ready function
* the request and data hold while refused
* the message FIFO has room
* no ready or request is shown before the sweep is done or in any cycle of
  reset
* a register response was requested, and a write is answered in the cycle
  after it is taken
* ready is low while a read is open and otherwise in at most one of two
  cycles, and an entry access waits at most one cycle for the read port
* every table read returns the entry as written up to its own cycle, by a
  shadow copy of the table
* a sweep refused the write port writes within three cycles
* the three sets never share a vector
* a requested vector is in ``waiting`` or ``next`` in the next cycle with the
  accepted count of the request cycle as the set's record
* ``next`` is filled only while ``waiting`` is not empty
* reset clears the sets and sets the masks
* a ready function has an unmasked eligible vector
* the vector of a message withdrawn at a BME fall is pending in the next cycle

3.5 Error logger
----------------

Six sources report events. In order of priority they are the two receive
segments, the MMIO target, the two completion lanes of the buffer and the
buffer's completion timeouts. Each source can raise an event every cycle. An
input stage registers every event with its owner decoded to one bit per
function, its code decoded to one status bit, and its same-owner compares with
the other sources, so the capture cycle holds no compares. Status bits, the
first-error code and the lost flag are updated in the cycle after an event
arrives. The first source in priority order captures for its function, and
every source writes the captured header into its own header RAM, so six
captures in one cycle need no arbitration. A register read fetches all six
banks and keeps the one that captured. An event for a function that does not
exist is logged on the PF. The two receive segments share an
``ebl_rx_pair_queue`` of eight entries that takes both in one cycle and keeps
their order, and every other source has a four-entry FIFO. The five queues
reach the controller through a round robin and an output register. An event
that finds its queue full sets the function's lost flag instead, so no logging
path ever waits.

A register write is taken in any cycle in which no read is open. It is
applied in the next cycle and answered in that cycle with the error of its
address decode. A W1C of ERR_STATUS is still applied ahead of an event in the
same cycle. A read samples the capture state and fetches the header banks in the
cycle after it is taken, when every earlier write has been applied, and it is
answered in the cycle after that. ``req_ready`` is low from the take of a read
until its answer, and in the first cycle after reset.

The checker ``ebl_err_log_chk`` asserts the following:

* the event port holds while refused and carries a legal code
* one queue is popped at a time and never when empty
* every event either enters its queue or sets its function's lost flag
* a capture is kept until its status bit is cleared or its function is reset
* a register write is answered in the cycle after its take and a read in the
  third cycle, and ``req_ready`` is high whenever no read is open
* a W1C of ERR_STATUS clears its bits in the cycle after its take unless an
  event of that cycle sets them again, and a read of ERR_STATUS returns the
  status of the cycle before its answer
* quiesce clears status and capture
* the acknowledge follows quiesce
* a captured code has its status bit set

3.6 DMA requester and tag manager
---------------------------------

The requester accepts engine requests on the AXI slave, queues them per
function until they are translated, and splits them into memory reads and
writes. It also owns the DMA and internal tags. Its submodules are listed
below.

=====================  ===========================================================================
Submodule              Function
=====================  ===========================================================================
``ebl_dma_regs``       DMA_STATUS, CPL_TIMEOUT and quota registers, deadline and quarantine ticks, reset quarantine
``ebl_dma_axi``        AXI side (address acceptance and the write side)
``ebl_dma_front``      AR and AW skid buffers, checks, ID ownership, slot and line reservation
``ebl_dma_xsched``     Untranslated list per function, lookup pipeline to the TLB, cancels
``ebl_dma_desc``       Descriptor pool, read and write queue per function, head pick
``ebl_dma_tags``       Tag state, deadlines, quarantine, retire lane
``ebl_dma_itags``      Internal tag takes and grants, caps and pool reservation
``ebl_dma_rd_path``    Read side (block lists, read engine and issue lists)
``ebl_dma_blk``        Free lists of the read blocks, one per data bank
``ebl_dma_rd``         Read head queue, quota and pool check, reservation, error exit, arm
``ebl_dma_rd_split``   Burst queue, chunk split, tag and block allocation, context register
``ebl_dma_rd_issue``   Read issue list per function, read transmit source
``ebl_dma_wr_path``    Write side (write data buffer and write engine)
``ebl_dma_wbuf``       W channel, strobe checks, write order queue, write line store
``ebl_dma_wr``         Write split, write transmit source, B responses
``ebl_dma_fence``      Translated requests in flight per function and epoch
``ebl_dma_pkg``        Count and field widths shared by the submodules
=====================  ===========================================================================

The submodules share the two interfaces in the next table, besides the unit
interfaces of the requester. ``ebl_dma_req`` connects the flat ports of
``ebl_dma_desc`` and ``ebl_dma_tags`` to them.

======================  ===================================  ================================================
Interface               Contents                             Modports
======================  ===================================  ================================================
``ebl_pick_if``         head picked for the read engine      ``rd`` (``ebl_dma_rd_path``), ``wr``
                        (``rd_valid``) or the write engine   (``ebl_dma_axi``, ``ebl_dma_front``,
                        (``wr_valid``), one a cycle          ``ebl_dma_wr_path``)
``ebl_tag_event_if``    read tag allocation with its tag,    ``rd`` (``ebl_dma_rd_path``), ``front``
                        reads sent or flushed, slot arm      (``ebl_dma_axi``, ``ebl_dma_front``)
======================  ===================================  ================================================

**Acceptance.** AR and AW each enter a two-entry skid FIFO. A request is
checked against the rules of the Eboli-HIF Host Interface Specification,
section 7.1, and accepted with a descriptor taken in the same cycle. The
descriptor enters its function's queue one cycle later. An ID is owned by one
function at a time through a count and a function per ID. Until the reset
quarantine of ``ebl_dma_regs`` has run for 17 quarantine ticks after
``rst_n``, no address is accepted.

**Descriptors.** The 256 descriptors are allocated from a bitmap in flops by
find-first and freed one a cycle. Each function has a read queue and a write
queue, linked through a ``next`` array in flops. The address, PASID, length
and slot or ID of each descriptor are kept in the head RAM, the write line
information in the write-info RAM, and the translation in one of two result
RAMs, one for each TLB result lane, because both lanes can write in one
cycle.

**Translation scheduling.** Untranslated descriptors wait in a list per
function. A round robin over functions with work and room in the miss buffer
picks one a cycle, the lookup RAM is read, and the lookup goes to the TLB in
the next cycle. Lane 0 answers two cycles after the lookup. A lookup answered
``XLATE_RETRY`` goes back to the front of its list one cycle later, through a
register that keeps the TLB answer off the list links. Retries go to the front
because a function's reads leave in queue order. A retry sent to the tail of a
long list would wait behind every younger lookup, whose misses then take the
function's miss and walk capacity for pages far ahead of its queue head. The
TLB gives no answer for a function in reset, so a lookup whose answer is
missing when it is due leaves the lookup state, and its descriptor can be
freed. A descriptor that is cancelled gets no result from the next cycle on.

**Head pick.** One round robin per direction picks a function whose head is
translated and, for a write, whose data is stored. A head past its deadline,
in reset or with BME clear is picked without its translation, so that it is
answered SLVERR in time. A hit that lands in the cycle of such a pick goes to
the engine with the head, and a later answer is neither counted nor taken as
its translation, because the engine releases only the count it was given. Such
read heads go first, and a read that waits for buffer space yields the engine
to them. Reads and writes alternate when both are picked, and the chosen
head's RAMs are read in the pick cycle. A read queue is picked ahead of the
engine's outcome. Each function keeps the number of its reads in the engine
(at most four), the next descriptor to pick with its translated flag, and the
descriptor behind that one, so a translated stream of one function is picked
every cycle. Each queue also keeps the descriptor behind its head. With these
held in flops, a grant or an outcome of the read engine is followed by one
link of a queue instead of two. The urgent flags of the read queues and the
non-empty flags of all queues are registered a cycle ahead from the next state
of the queues, to keep them off the inputs of the round robins. Only the
oldest read of a function is picked untranslated. When the engine sends a read
back, the count is cleared and the pick restarts at the queue head, and the
engine drops the younger reads of that function that it still holds.

**Reads.** The read engine is a pipeline that takes one head a cycle. A picked
head arrives with its RAM data a cycle after the pick, and its chunk count,
block count and first chunk are worked out from the MRRS of that cycle and
written into a three-entry head queue. The pick is allowed while the queue and
the pick in flight leave a free entry, which needs registered state only. The
oldest entry is checked in one stage. A bad read (error, fault, reset, BME
clear or deadline) moves to the error register and pops. Its fault record is
sent first and its slot is then armed SLVERR. With the error register busy, a
bad read is sent back to its queue instead, so it never holds a good head of
another function. The deadline flag of every entry is registered a cycle ahead
from the stamp the entry will hold, once for the tick count as it is and once
for the count after a tick, and the tick step of ``ebl_dma_regs`` picks one.
The check sees the same deadline as a compare with the tick count would, but
the tick count reaches no reservation or queue pop in the same cycle. A read
over its function's tag or block quota is sent back and the function is not
picked again until it frees a tag or a quota register is written. A read that
fits its quota but not the free pools waits in the stage. It is sent back if
an urgent head waits in a queue or a bad head waits behind it.

The quota headroom of each function is registered from the tag manager's
counts, which follow a reservation by one cycle, so the headroom lags a
reservation by two cycles. The check adds the chunks and blocks of the
reservation of the previous cycle when it is of the same function. Older
reservations are in the headroom, and releases only widen it, so the check
is exact for reservations and needs no spacing between heads. The free tag
count and the per-bank block counts are updated in the cycle after a
reservation and are compared directly.

A reserved burst enters a two-entry burst queue. The splitter takes the chunks
of the head burst one a cycle. Each chunk takes one tag, up to eight blocks
and one context write, and the geometry of the next chunk is worked out a
cycle ahead. Chunks are ``min(MRRS, 512)`` bytes on aligned boundaries, so a
512-byte read costs one cycle and a 4 KB burst eight. The context register
gives way to an internal tag context, and the arm is sent as the last context
of the burst leaves. An error or reject arm takes a cycle without a burst arm.
If it loses, the splitter holds back its next last chunk, so such an arm waits
two cycles at most. Memory reads join their function's issue list, which is
linked through a link RAM with the read fields in an info RAM, and leave in
grant order through a four-entry request FIFO. The first three entries of each
list are held in registers, and a grant or a flush only shifts them. One list
is popped a cycle. A pop from a list of four or more entries reads the link
behind its new third entry in the next cycle, from the popped function and its
second entry held in registers, so the grant does not reach the link RAM. The
entry lands two cycles after the pop, in the register its place in the list
has moved to by then. When the function is popped again in the cycle after,
the second entry is the one landing, and its read address is taken from the
RAM output, so one function can be granted in consecutive cycles. The info RAM
is read in every cycle in which a list is ready, at the head of the function
that the arbiter names, so neither the grant strobe nor the flush pick reaches
it. When BME clears or the function is reset the list is flushed to the tag
manager, and a flush that loses to a grant holds off the grants of the next
cycle. A tag that the tag manager reports stale is marked in a flag per tag,
and the three entries in registers carry their marks with them, so a stale
head is never offered for a grant and is dropped through the flush path
instead. With every lookup a TLB hit and a grant in every cycle,
``make test TESTS=dma_rd_rate`` measures 200 reads of 512 bytes of one
function leaving the issue lists in 200 cycles. In that test no list holds
more than one read, so the link RAM is not read. ``dma_rd_deep`` keeps lists
of four reads or more and pops one function in consecutive cycles 344 times,
one read a cycle.

**Tags.** There are ``NUM_TAGS`` DMA tags and P internal tags (tags
``NUM_TAGS`` and up), where P is ``int_pool(NF)`` of ``ebl_pkg``, 64 with 0
VFs and 128 otherwise. P is the ``ITAGS`` parameter of ``ebl_dma_tags``, so a
proof can build the pool smaller. Each tag has a state (``TS_FREE``,
``TS_RSV``, ``TS_SENT``, ``TS_QUAR``), an owner and stamps in flops. The
deadline tick of ``ebl_dma_regs`` is CPL_TIMEOUT divided by eight, and the
divider restarts on every write of the timeout. A DMA tag times out eight
ticks after its request's acceptance and an internal tag eight ticks after its
issue. The age compares are registered per tag, with a compare against a stamp
written in the same cycle discarded, so the tick count drives only these flops
and a deadline is seen one cycle after its tick. The issue stamps count a
second tick, the quarantine tick, whose period register follows a raised
timeout at once and a lowered one only 17 quarantine ticks after the last
write, when the tick under way restarts with the new period. Internal tags
keep a second stamp of the deadline tick for their deadlines. The quarantine
of a tag therefore never counts in ticks shorter than those of the timeout its
read was issued under, and the cost is one 6-bit stamp per internal tag and
one period register. During the reset quarantine no read has been issued since
``rst_n``, so a write sets the period at once, lower or higher. Retires are
picked from the pending flags one a cycle by find-first, leave on the retire
lane and take effect in the buffer three cycles later. A tag whose retire is
pending or on its way is held out of the free pool when it is released, until
the retire has passed, so that the retire cannot reach a new owner. This keeps
the release out of the retire search. A DMA tag is listed from its allocation
until its memory read leaves the request FIFO or is dropped, and a listed tag
is not retired. When it falls due after its push, the retire search picks it
once as a notice to the issue list instead, and its retire is picked when it
is off the list. Its memory read therefore never leaves after the retire, and
its count is never released while the request can still leave. A request
already granted when the notice arrives is sent, and the tag is retired after
it. A marked tag behind its list head is dropped once the entries ahead of it
are gone. Reads of a function join its list in acceptance order, so those
entries fall due no later than it does. A released tag that was retired before
its terminating completion stays in ``TS_QUAR`` until 17 quarantine ticks
after its issue. Every tag leaves ``TS_QUAR`` only in a cycle where no retire
for it is on the lane, so the quarantine never relies on the tick being slower
than the lane. A tag leaving quarantine is counted free one cycle after its
state changes.

**Internal tags.** ``ebl_dma_itags`` takes one request a cycle, the walker
and the invalidation unit in turn, writes the tag's context in the next cycle
and grants it in the cycle after, provided the request stayed raised and no
function reset has marked the tag. A tag whose grant is withheld is cancelled
through the retire lane, also when the reset sweep marked it first, so it is
answered to no unit. A function may hold eight tags, quarantined ones
included, and seven for prefetches. A function reset retire (``RET_FLR``) made while ``link_up`` is low, or while
the function is in the reset that a link down started, is marked on the tag.
When its retire leaves on the lane, the tag leaves the function's cap count
and is flagged uncounted, and the put at the end of its quarantine lowers
only a second count per function, of every tag not free. The reservation
uses that second count, so such a tag is neither counted against the cap
nor taken as free. The free count and the number of functions holding none
are compared in a registered spare count, which is taken from the state a
cycle old less any take of that cycle, so it can only undercount. A function that holds tags may
take another only while the spare count is positive, and a function that
holds none may always take one, so the reservation holds without a search. A
drop marks the line unwanted on the retire lane (``RET_STALE``) and leaves
the tag outstanding until its timeout, a function reset's sweep or its
completion, any of which then ends it without an answer. The users drop only
the tag of an unsent read that shows no due, so no retire answered to the user
can be under way at the drop. A tag whose read has left, or whose retire is
pending or sent, is kept by its user until the answer. An
internal tag's deadline runs from its take, which is the issue of its table
or ring read (Eboli-HIF Host Interface Specification, section 11), so it can
pass while the read still waits in its transmit source for non-posted
credits. The pool shows every internal tag that has reached its deadline or
has a retire pending or sent on a ``due`` vector, and each user registers
the bit of every waiting read's tag and holds the read from the next cycle.
A read is therefore never granted after the cycle in which its tag's
deadline is seen. A read granted before that is reported back two cycles
after its grant, and its tag is listed until the controller accepts the
read, like a DMA tag on its issue list. An internal tag's retire is picked
only when it has been pending for three cycles, which covers the user's
register and its report, and only when the tag is not listed. A read still
waiting is then answered by the timeout and withdrawn unsent, and a read
already granted leaves before its tag is retired.

**Read blocks.** The 64-byte blocks of the reassembly buffer are kept in
eight free lists, one per data bank (bank is block number modulo 8). A list is
a FIFO of row numbers in a 1R1W RAM with its head in the RAM's output
register. Rows never handed out since reset are counted instead of listed, so
the lists need no fill after reset. A chunk of *n* blocks takes one block from
each of the banks ``p`` to ``p + n - 1`` modulo 8, where ``p`` is a rotating
pointer, and is allocated when each of those lists has a head. The drain
returns two blocks a cycle, always of different banks, each to its own bank's
list. A reservation counts the blocks it will take from each bank in the
same order, so the check of a whole burst is exact.

**Writes.** ``ebl_dma_wbuf`` keeps accepted writes in AW order in a 16-entry
write order queue and takes W beats through a beat register into the
strobe checks. Beats are stored in 256 lines of 128 bytes held in two
single-port banks by the line's low bit. A stored beat has the bank first,
and a line read for the write engine waits a cycle on the same bank. Lines
are allocated from a bitmap by find-first. ``ebl_dma_wr`` activates one write
per function, splits it on MPS boundaries, issues memory writes in grant
order through a four-entry request FIFO, and feeds the payload lines through
an eight-entry job FIFO and a two-entry line FIFO. A write cut off by BME, a
reset or its deadline drains its remaining lines. Its deadline flag is
registered a cycle ahead in the same way as those of the read head queue, so
the tick count does not reach the write source's ready, the transmit grant
or the read issue lists behind it in one cycle. B responses are kept in one
256-entry queue in flops in the order writes finish. Writes of one function
finish in acceptance order and an ID belongs to one function at a time, so
this single queue keeps the order per ID. Write faults wait in a four-entry
FIFO, and read faults are reported first.

**Fence.** ``ebl_dma_fence`` counts, per function and epoch, translated
requests not yet finished. A read's count moves to its tags, one per chunk,
and returns with their release. A lookup still in the TLB pipeline holds its
function busy for both epochs, and ``noncur_idle[f]`` is set while the count
of the other epoch is zero. A read tag is given back, and its count
released, only after its memory read has left or been dropped.

The checkers ``ebl_dma_req_chk`` and ``ebl_dma_epoch_chk`` assert the
following. The second holds the items on the fence, the read tags, the
descriptor hand-off and the write order.

* no AR or AW is ready during the reset quarantine, and B holds while refused
* a descriptor or write line is allocated only when free, the reserved lines
  never exceed 256, and no function holds more than 256 descriptors
* a tag is allocated only when free and covered by a reservation, the count
  of free DMA tags stays within ``NUM_TAGS``, and a retire names a live tag
* no tag is allocated while a retire for it is on the retire lane
* a chunk never takes more blocks than the reservations hold, and a chunk
  covered by them finds a head, or a refill under way, in every bank it takes
* the internal tags counted against a function's cap never exceed eight
  (checked again by ``ebl_dma_tags_chk``)
* a block is allocated only when free and freed only when allocated, so no
  block is ever on two free lists, two blocks freed in one cycle lie in
  different banks, no bank list holds more than its bank's blocks, and the
  unreserved count of a bank never exceeds its free blocks
* a reservation fits the block pool, a pick always finds room in the head
  queue, a head resolves one way only, a burst is queued only with room, and
  a function has at most four reads in the engine and never more than its
  queue holds
* a context held under an internal context does not change, and a burst arm
  leaves with its last context
* grants hit ready functions, requests hold while refused, and read requests
  carry DMA tags only
* the request, job and write order FIFOs are never pushed when full, and the
  B queue never exceeds 256 entries
* a cancelled descriptor gets no translation result from the next cycle on
* no memory read leaves for a tag that is not outstanding or was retired, and
  no read tag is given back while it is still on its issue list
* the fence releases never exceed the counts, a count under the non-current
  epoch keeps its function from looking idle, and no memory write is taken
  by the controller, nor a memory read tag issued, while the count of its
  function and epoch is zero
* a write is picked only for an idle function and counted when its
  translation hit, and the dones of memory writes come in request order

The checker ``ebl_dma_wr_chk`` asserts the following:

* a memory write is granted only with BME set and no BME fall held
* a write cut off is answered only once every memory write granted to it
  has been sent or withdrawn, and none of it is granted after
* a memory write is offered only while it is counted outstanding
* a write with a withdrawn memory write is answered SLVERR, and one without
  is answered by its last memory write's outcome

The checker ``ebl_dma_tags_chk`` asserts the following:

* an internal tag is taken only from the free pool, never while live,
  quarantined or on the retire lane
* no tag is handed out while outstanding, within 17 quarantine ticks of its
  last issue after a release with quarantine, in the reset quarantine, or
  while a retire for it is on its way to the buffer, by a shadow of every tag
  kept from the unit's ports
* a take leaves the function at eight tags at most, and a prefetch take at
  seven
* a grant goes only to a raised request, never twice in a row, and with a tag
  still live
* a withheld grant is cancelled in its grant cycle, while its tag is taken,
  never granted, not yet settled for retire and not on the retire lane
* an internal tag that was never granted is retired only as a cancel
* a drop names a live tag that is not due and was not dropped before
* an internal read is reported granted only on a tag with no retire, is
  accepted by the controller only once reported, and its tag is retired only
  after the read has left
* the free internal tags never fall below the number of functions that hold
  none, and never exceed the pool
* each function's cap count and held count equal its internal tags not yet
  counted free, less the uncounted ones for the cap count, and the free and
  held tags add up to the pool
* a tag leaves its function's cap only at a function reset retire of a link
  down, once, while its function is in reset
* a tag released with quarantine is handed out no sooner than twice the
  completion timeout in force at its last issue, and the reset quarantine
  lasts at least twice the timeout last written during it, or its reset
  value

3.7 Completion reassembly buffer
--------------------------------

A completion piece passes four stages, named ``a`` to ``d`` in the code. The
input stage (``a``) registers the lanes and the retire lane. The context stage
(``b``) reads the static context of the tag from a 1R1W RAM, one copy per lane
and a narrow copy for the retire lane, and reads the tag's dynamic state. The
check stage (``c``) checks the header against the request in
``ebl_cpl_buf_check`` and places the completion in the request by byte count
and lower address. The update stage (``d``) in ``ebl_cpl_buf_tags`` applies
the retire lane first, then lane 0, then lane 1, merging updates of one tag in
one cycle. Its writes are registered and applied to the state a cycle later,
so the writes of the last two cycles are forwarded to the read stage. The
dynamic state (``TAG_ACTIVE``, ``TAG_COMPLETE``, ``TAG_RETIRED``, received
block map, error, terminating and dropped flags) is an array in flops of one
entry per tag. The group of sixteen entries that each source writes is decoded
from the read stage ahead of the write, so a write enable drives one gate per
group. A stale retire only sets the dropped flag, and a dropped tag is
finished silently and released without quarantine when its terminating
completion arrives. A cancel retire ends an internal tag without quarantine.
Reserved status values count as UR. A function reset answers a complete chunk
SLVERR, and a timeout of a complete tag is ignored because every tag of a
burst expires at the same age.

``ebl_cpl_buf_align`` rotates each payload by the DW offset of its lower
address and merges it with the tail of the previous piece, giving at most two
blocks per lane and beat. The blocks go to the write queue of their bank.
``ebl_cpl_buf_bank`` has eight banks, each a single-port RAM of 512-bit rows,
and a six-entry write queue per bank and lane. The two blocks of a lane sit
in consecutive banks, so every queue takes at most one push a cycle. The lanes
are refused while any queue holds more than one entry, because five more
beats may be past the ready decision. The drain has priority on a bank port,
and the two lanes alternate when both wait.

The depth of the write queues follows from the load on the bank ports at the
full link rate with completions in random order. The link carries 90.1 bytes
of payload a cycle in 64-byte completions, which is 1.41 segments a cycle or
0.70 on each lane. A 64-byte completion at an aligned address writes one
block, and the drain reads every block back once, two a cycle from
consecutive banks. In random order every block lies in any of the eight banks
alike. The figures per bank are given below.

=================================================  ===========================
Quantity                                           Per cycle
=================================================  ===========================
Block writes of both lanes                         1.41 / 8 = 0.18
Drain reads                                        1.41 / 8 = 0.18
Port use                                           0.35 of one port
Pushes into the queue of one lane (a)              0.70 / 8 = 0.088
Chance that the drain takes the port               2 x 0.70 / 8 = 0.18
Chance that a waiting entry is written (s)         0.78, after the drain and
                                                   the other lane
=================================================  ===========================

A queue then behaves as a single-server queue with one arrival and one
departure at most a cycle, and an entry waits at least one cycle. At the
ready decision it is non-empty with a probability of about 0.11, and the
probability falls by r = a(1 - s) / (s(1 - a)) = 0.027 for each further
entry, so a queue holds two or more entries in about 0.3% of cycles. With
the lanes accepted while every queue holds at most L entries, the queues
need L + 5 entries. With L = 0 one of the sixteen queues is non-empty in
about 85% of cycles, which leaves far less than the 1.41 segments a cycle of
the link. With L = 1 the sixteen queues refuse the lanes in about 5% of
cycles, so the lanes can still take 1.90 segments a cycle, and the
controller delivers what was held back at the datapath rate of 2 segments.
The queues therefore have six entries. An unaligned read adds at most one
write for the tail of each completion, which the margin covers.

A host that sends every completion into one bank is limited to one write a
cycle, and the lanes are held while that bank's queues stay above one
entry. Only the receive path is held, and a completion never waits for space
in the buffer.

Timeout events go to the error logger on a port of their own, one a cycle at
most because the retire lane ends one tag a cycle, so a completion never
waits behind the logging of a timeout.

``ebl_cpl_buf_order`` keeps the read slots in flops. Each slot holds the ID,
the chunk count, the finished count, an armed and an error bit, and a link to
the next slot of its ID. A slot is ready when its chunks are all finished.
Slots are drained in rounds. A round takes every ready, armed slot when it
begins, and a round robin picks one of its slots that is at the head of its
ID's list each cycle. The round ends when none of its slots can go. A new
round then takes the ready slots again, so a ready slot never waits for one
that became ready after its round began, which gives the drain bound of the
Eboli-HIF Host Interface Specification, section 11.1. The picked slot leaves
its list in the next cycle.

``ebl_cpl_buf_drain`` takes picked slots into a four-entry slot FIFO, walks
the slot's tags in chunk order through the first-tag and next-tag link RAMs
into a four-entry chunk FIFO, issues two blocks a cycle from different banks
and returns R beats through a four-entry FIFO. A good chunk waits for its
data, and a failed one only for its queued writes. Blocks outside the chunk
and failed beats go out as zeros. Blocks, tags and the slot are freed after
use, a tag with ``release_quarantine`` when it was retired before its
terminating completion.

``ebl_cpl_buf_icpl`` keeps one answer entry per internal tag and the 64-byte
line of each in one RAM per lane. The lowest pending tag is answered first, to
the walker or the invalidation unit by the tag's destination. The search for
it runs on the next state of the pending bits and is registered, so the pop,
the line read and the release start from flops.

The checker ``ebl_cpl_buf_chk`` asserts the following:

* the lanes hold while refused, and R holds while refused
* the lanes are refused only while a bank write queue is near full or the
  RAMs start up, never for error logging
* no bank write queue and no R FIFO is pushed when full, and a bank write
  queue does fill (cover)
* a block is queued and written once per allocation, the two blocks of a
  piece lie in different banks, and the two blocks of a beat are read from
  different banks
* the drain reads a block only after its write and frees it with no write
  queued
* every block that holds a byte of a DMA chunk is freed exactly once after
  the chunk's context is written, whether the chunk completed or was
  retired, and the tag is released only once all of its blocks are freed
* a tag is released only while allocated and not on both lanes in one cycle,
  a context is written only for a free tag, and a slot is opened and freed
  once
* R bursts are not interleaved and RLAST falls on the burst length
* contexts of a slot arrive in chunk order, and a piece continues the
  completion of the lane or beat before it

3.8 TLB
-------

The TLB answers a lookup in three stages. The request is registered, all
``TLB_ENTRIES`` entries are compared in the compare stage, and the hit is
selected and answered on lane 0 in the select stage, two cycles after the
lookup. Entries are flops in ``ebl_tlb_array``. The page number bits below the
page size are ignored in the compare (``vpn[3:0]`` for 64 KB and 2 MB pages,
``vpn[8:4]`` for 2 MB pages). An entry replaced at the end of the compare
cycle is answered from the copy saved at the install. The victim is the
lowest free entry, else the leaf that the tree pseudo-LRU of ``ebl_tlb_plru``
points at. The tree is updated by select-stage hits first and then by the
install. An install drops any older entry that overlaps the new page in any
size, so a lookup never hits two entries.

``ebl_tlb_miss`` holds 16 entries, at most eight per function, in the states
``MISS_FREE``, ``MISS_NEED``, ``MISS_WALK`` and ``MISS_READY``. A miss on a
page that already has a walk issued joins it as ``MISS_WALK``. A round robin
over ``MISS_NEED`` entries whose function is not walker-busy issues walks, and
every entry of the same page moves to ``MISS_WALK`` with it. A walk result is
registered, installed and applied to parked misses. A result is stale when an
invalidation in scope of its page, or a reset of its function, arrives with it
or while it is installed, and its misses return to ``MISS_NEED``. A neighbour
install (``rsp_neighbour``) takes the same path and wakes parked misses of its
page, but it is stale on any invalidation of its function and sends no miss
back to ``MISS_NEED``. A round robin over ``MISS_READY`` entries sends one
wakeup a cycle on lane 1, with the epoch sampled in the delivery cycle. The
last free entry is kept from functions that cannot take an internal tag
(``func_held``), so that their misses, which cannot walk, never fill the
buffer for the others.

The checker ``ebl_tlb_chk`` asserts the following:

* lane 0 answers every lookup of a function not in reset
* lane 1 carries only hits or faults of parked descriptors
* a fault status comes with a fault code
* a walk is requested only for a function that is neither busy nor quiesced
* entries are unique and at most one hits
* a function holds at most eight misses and is flagged full then, and a
  function that cannot take an internal tag is flagged full at the last free
  entry
* a descriptor is parked at most once
* no entry of a function survives its acknowledge
* lane 0 carries the epoch of the compare cycle and lane 1 that of the
  delivery cycle
* a ready miss leaves READY in an invalidation of its page
* a wakeup picked in that cycle is not delivered

3.9 Context cache
-----------------

The cache holds 128 PASID-table entries in flops, keyed by function and PASID.
A lookup is registered, compared and selected in one cycle because the key is
26 bits, and answered two cycles after the request. An install is registered
before it is written, because the walker forms it late in its cycle, so an
invalidation in either cycle covers it. An install of an existing key rewrites
that entry, else the lowest free entry is taken, else the entry under a
pointer that moves past every victim. A function in reset takes no install.

The checker ``ebl_ctx_cache_chk`` asserts the following:

* keys are unique
* every lookup is answered exactly two cycles later and every answer was
  requested
* nothing in scope of an invalidation survives it, a same-cycle install
  included
* no entry of a function survives its acknowledge
* an install carries known values

3.10 Table walker
-----------------

``ebl_walker_slots`` holds 24 slots, eight for demand walks and sixteen for
prefetches. ``ebl_walker_entry`` registers a walk request before it takes a
slot, because the TLB forms it late in its cycle, and limits a function to
four demand walks (``func_busy``), so that every parked miss of a function can
walk at once. The busy flags are registered from the walks held and the walk
taken a cycle earlier, because the TLB's miss pick reads them late. The types and table index helpers of the slots are in
``ebl_walker_pkg``. The slot registers stay in ``ebl_walker_slots``, and their
next state and results are formed in ``ebl_walker_slot_update``. A slot steps
through ``W_START``, ``W_LOOK``, ``W_CTX``, ``W_PASID``, ``W_ADDR``,
``W_READ``, ``W_JOIN``, ``W_DONE`` and ``W_ABORT``. In the start step a round
robin picks one slot a cycle and the caches are looked up in the next cycle:

* a hit in ``ebl_walker_leaf`` (32 level-1 lines of eight PTEs) finishes the
  walk and marks the line used
* a leaf line already being read parks a demand walk in ``W_JOIN`` until a
  line read finishes, and frees a prefetch slot
* a hit in ``ebl_walker_upper`` (32 checked level-4, 3 and 2 pointers)
  starts the read one level below the hit
* otherwise the context cache is read, ``ebl_walker_pasid_line`` forms the
  PASID-table line address (the base and PASID are registered ahead of the
  58-bit add), and the walk reads from the root

Each table read fetches one aligned 64-byte line through
``ebl_walker_reader``, and ``ebl_walker_check`` checks the entry, the first
failing check naming the fault. A slot becomes stale once an invalidation
covers an entry it has read or the context it is fetching, and it restarts
through ``W_ABORT`` after the reader lets go of the slot. The upper-level
cache chooses its install slot with ``ebl_fill_slots``.

A level-1 line is registered before it is placed in the leaf-line buffer, and
the victim is chosen in the next cycle from registered state alone. A line
already held is rewritten in place. A function that holds 16 lines replaces
its own oldest used line, else its own oldest line. Otherwise a free line is
taken, else the oldest used line, whose leaves are already in the TLB, else
the oldest unused prefetched line. The age order is a 32 x 32 matrix of
older-than bits, updated when a line is placed or used, so the oldest member
of any set is found by one AND over each row and a victim always exists.
Lines read by a demand walk are placed as used and prefetched lines as
unused.

``ebl_walker_neighbour`` installs the other leaves of a used line. A line used
by a completion and one used by a buffer hit are each registered, and their
eight PTEs are checked in the next cycle. The line is then queued in one of
four entries with a mask of the PTEs that pass, the demanded one excluded. One
PTE a cycle leaves the queue, lowest first, and ``ebl_walker_answer`` sends it
to the TLB in a cycle without a walk answer. An invalidation or reset of a
function clears every queued entry and registered line of it in its cycle and
holds back an install of it in that cycle. A used line that finds no free
entry installs no neighbours.

The reader requests one internal tag at a time, demand walks first, and
withdraws the request when its function enters reset or has BME clear, or when
the full flag of the request's kind rises (``func_full`` for a demand walk,
``func_pf_full`` for a prefetch). A read that waits for a tag its function
cannot take, by the cap or by the pool reservation (the tag manager's full
flags registered in ``ebl_walker``), gives up its slot once every slot of its
kind is taken, so that such functions never hold the slots that another
function needs. While a slot is free the walk keeps its place, so a function
at its cap of live tags goes on as soon as one returns. A demand walk is
parked in one of eight park entries of ``ebl_walker_entry``, one a cycle while
an entry is free. It needs no invalidation tracking there, because it starts
again from ``W_START`` when it returns. A parked walk returns to a free demand
slot once its function can take a tag, taking turns with the walk in the entry
register. A prefetch that waits the same way is freed without an answer. A
function reset drops its parked walks. The slots register BME per slot, and a
read that waits for its tag while BME is clear ends its walk with the BME
fault (a prefetch slot is freed without an answer). A read that already holds
its tag is sent once BME is set again, and its walk goes on. A read whose tag
the pool shows due while it waits for its transmit grant, as happens when its
deadline passes while non-posted credits are held, is held from the next cycle
and ends its walk with READ_ERR when the timeout answer arrives. Every
transmit grant is reported to the pool with its tag two cycles later. A read
given up because its walk went stale keeps its tag. The read is still sent if
the tag was granted, the slot lets go of it, and its completion matches no
slot and is discarded. Only a function reset drops a tag, and only that of an
unsent read that shows no due. A sent read of a function in reset keeps its
slot until the answer that the reset's retire brings.

A miss on any page of a leaf line that another slot is already walking joins
that walk, whatever level the walk has reached, and a function may hold four
demand walks and eight parked misses. Cold misses therefore overlap instead
of waiting two at a time behind each other's dependent reads. In
``xlate_scatter`` (``make test``), 48 cold misses 2 MB apart of one function,
at 100 to 300 cycles of latency, are all answered in 6,390 cycles, 133 cycles
a miss or 532 cycles per walk slot, with 114 table reads.

Grants of the transmit source go into a four-entry FIFO, and a grant takes the
lowest ready slot of its function. A completion is matched in the cycle it
arrives, so an answered tag is never dropped afterwards.

``ebl_walker_prefetch`` registers each demand use of a line and follows four
streams of function, PASID and leaf line. Two demanded lines in a row open a
window of four lines past the demanded one, and one whole line is prefetched
at a time. Any invalidation of the stream's function, or its reset, stops the
stream. ``ebl_walker_regs`` holds PASID_BASE and PASID_SIZE per function and
answers in the next cycle.

The checker ``ebl_walker_chk`` asserts the following:

* every answer belongs to an open walk
* a walk is taken only with room and for a function that is not busy
* a function has at most four open walks, parked ones included
* the acknowledge comes with no work of the function left
* every neighbour install passes the leaf checks
* none of a function is sent in a cycle with an invalidation or reset of it
  and none queued before an invalidation survives it
* every placed leaf line has exactly one victim
* no function holds more than 16 leaf lines
* a read waiting for a tag that its function cannot take gives up its slot
  within twelve cycles while every slot of its kind is taken and a park entry
  is free, and the park is never pushed when full
* a tag request is raised only below the cap of its kind, outside reset and
  with BME set, keeps its function, kind and address until its grant unless
  withdrawn for one of those reasons, is granted only while requested and
  names an aligned line
* no answered tag is dropped, a tag is answered or dropped only while the
  walker holds it, and a dropped tag is not due
* a grant hits a ready function with BME set
* every table read is 16 DWs at offset 0

3.11 Invalidation and fault unit
--------------------------------

``ebl_inval_regs`` holds the command and fault ring registers. A register
write is taken in any cycle in which no read is open, answered in the next one
with the error of its address decode, and applied in that cycle with its byte
lanes merged into the addressed function's own fields. A read registers the addressed function's
fields in the cycle after it is taken, ahead of the response mux, and it is
answered in the cycle after that. ``req_ready`` is low from the take of a read
until its answer. ``ebl_inval_fetch``
reads the line of each function's head command on an internal tag, chosen
round robin over functions, into a line RAM of one 64-byte row per function.
After a request is withdrawn no new one is made for four cycles, so a late
grant is seen as stale and given back. A function that reaches its cap or is
held off by the pool reservation gives up its turn at once, and the next
function is picked without that wait, because its request is raised no earlier
than four cycles after the last one. Read requests wait in a four-entry send
queue. A line read whose tag the pool shows due, by its deadline while
non-posted credits are held or by a reset, is no longer offered from the next
cycle, and one whose tag is answered from the cycle the answer is registered.
Each grant is reported to the pool as the read enters the send queue. A
timeout then stops the ring with a read error, as it does for a read that has
left, and clearing the error reads the line again on a new tag. A ring that
stops or resets drops the tag of an unsent read once the tag shows no due. A
read that has left, or a tag that is due, is kept until its answer, which is
then discarded. A tag granted after its request was withdrawn is handled the
same way, and no new request is made until it is settled.

``ebl_inval_exec`` picks one function a cycle round robin among those with a
command in the fetched line, BME set and no command in execution, decodes the
command and broadcasts the invalidation. The epoch bit of the function
toggles with the broadcast. ``noncur_idle`` is trusted only four cycles after
a flip, one cycle more than the lookup pipeline needs. A WAIT parks the
function until the fence is idle and stays busy until its status write has
been accepted or the ring is stopped.

``ebl_inval_fault`` queues up to four records per function in a record RAM.
A record that finds its function's queue full is dropped as an overflow,
because holding ``fault.ready`` low would stall the faults of every function.
Each record waits for the function's writes retired to reach the count
recorded when the fault was taken. ``ebl_inval_txwr`` sends WAIT status writes
and fault records through a four-entry output FIFO, with the DW or record
repeated across the payload line. Interrupts of finished writes wait in an
eight-entry queue, and a write is granted only while the queue has room for
every interrupt in flight.

The checker ``ebl_inval_chk`` asserts the following:

* an invalidation and a WAIT completion happen only on a trusted idle
  fence, sampled two cycles earlier with no flip since, and the epoch
  follows the flips
* a WAIT is ended only after it was issued
* a function has at most one command in execution
* the transmit sources are ready only with BME set and no reset, and their
  requests, data and the interrupt hold while refused
* FLT_TAIL advances only after a write and a record goes only into a free
  slot
* a WAIT status write or a fault record withdrawn at a BME fall neither
  advances its ring nor leaves its queue
* internal tags are above the DMA range, granted only while requested or
  within four cycles of a withdrawal, owned when dropped, answered or read,
  never dropped when answered in the same cycle or while due, and at most one
  per function
* a ring read is granted only while its function owns a tag
* an internal tag request is a demand request, raised only below the tag cap
* no tag is owned when a reset is acknowledged
* a register write is answered in the cycle after its take and a read in the
  third cycle, and ``req_ready`` is high whenever no read is open
* a CMD_TAIL write is applied in the cycle after its take, and a read of
  CMD_TAIL returns the ring as it was in the cycle after the read's take
* no queue overflows or underflows

3.12 Transmit arbiter and packer
--------------------------------

Six sources feed the arbiter: DMA reads, DMA writes, walker reads, command
ring reads, invalidation writes and MSI-X messages. ``ebl_tx_credit`` gates
the posted and non-posted classes. A pick reserves the credits of the largest
TLP it can become, and the accepted request gives back what it does not use.
A class is open every cycle with room for two maximum TLPs, and with room for
one only, the cycle after a pick of that class is skipped. A source is
further masked when it was granted in the last cycle, when four of its grants
wait for their request, or when the grant order FIFO is full. The gate is
sized by the largest MPS of any function and not by the picked TLP. Behind a
receiver that advertises room for a single maximum TLP every posted TLP
therefore waits for the whole limit, and small writes never pass a large one
that waits for room.

``ebl_tx_sources`` gathers the six source interfaces into the request, header
and data arrays of the arbiter. ``ebl_tx_drr`` picks a function round robin
among those with a non-negative deficit. A function has work while one of its
sources is ready and it has BME set and no reset, whatever the credit gates
and the source masks. It keeps work for 31 cycles after, because a source
drops its ready for a few cycles between TLPs. While a function in credit has
work, only functions in credit are picked, so a cycle in which all their
sources are masked or wait for credits goes unused. This keeps the reads of a
function that has spent its quantum from passing the writes of one that waits
for posted credits. When none has work, one busy function is picked, every
deficit is replenished by its DRR_WEIGHT, and the next cycle picks nothing
while the new deficits are written. A function in credit is topped up only to
twice its weight, which keeps the rest of a round for a function whose source
stalled for longer than the hold. A debt below -16 KB is cut back to -16 KB
before the top-up. Inside the function a round robin per function picks the
source.

A gate that opens for one TLP at a time is open only a few cycles in each
credit round trip, and the other class of a function is open in between. A
function in credit whose TLPs of one class wait on a closed gate is therefore
given a pass for that class. With the pass it can be picked for that class
while out of credit, and it offers only that class until one of its TLPs is
granted. Without it, the function would spend its deficit on the open class,
be out of credit whenever the gate opened, and a 512-byte write behind a
single-maximum posted limit would wait for as long as the function's reads
kept coming. A pass is set in credit only, so it adds at most one TLP a round.

A pick is charged in the next cycle with its reservation, which is MPS for a
DMA write, 512 bytes for a DMA read and 64 bytes for the other sources. When
the packer takes the request, the bytes it does not use are refunded, so a DMA
write is charged its payload and a DMA read its requested bytes in the end.
The pick path holds no adder, and a function sees its own pick in its deficit
two cycles later.

The bound of the Eboli-HIF Host Interface Specification, section 7.4, is
derived below for a function *f* that has work, BME set and no reset
throughout an interval, with every weight at least the largest reservation
*M*. The deficit is counted here with each pick at its final charge, the
value the register reaches once the pick is charged and refunded. It rises
by the replenishes and falls by the charged bytes of the picks, so the picks
of the interval are charged ``n * w_f`` plus the fall of this deficit. The
steps are these.

* **Raise.** While *f* is in credit it has work, through the 32-cycle hold,
  so it is owed and no replenish can happen. At a replenish its register is
  negative and at most one refund of less than *M* lands before the top-up
  is written, so the register is below ``w_f`` and the cap at twice the
  weight does not cut the raise. Each of the *n* replenishes raises *f* by
  exactly ``w_f``. A function whose TLPs wait on a closed credit gate still
  has work, so the gate delays its picks without ending the round.
* **Below zero.** A pick in credit sees a register that lacks the function's
  pick of the cycle before, so picks in credit take the deficit at most
  ``2 * M`` below zero. A pass is set only while the register is not
  negative. The pick that makes it negative was granted two cycles earlier
  and ends the pass of its own class, so after the last pick in credit at
  most one pass is left, for the other class, and it adds one pick. A pick
  made out of credit in the cycle before a replenish adds one more, which
  that replenish pays back because ``w_f >= M``. The deficit therefore never
  falls below ``-4 * M``, and since *M* is at most 4 KB the debt cut at
  -16 KB is never reached.
* **Above zero.** The top-up stops at ``2 * w_f``. A replenish needs a
  source that is not masked, and a full grant order FIFO masks every source,
  so when the top-up is written at most eight picks still wait for their
  refund (seven in the FIFO and the pick of the cycle before). The deficit
  therefore stays below ``2 * w_f + 8 * M``, and the register below twice the
  weight plus eight refunds.
* **Link.** Up to 16 TLPs lie between the pick and the link. Eight are in
  the grant order FIFO, two in the packer (one being packed and its previous
  chunk), four in the segment queue, which takes a chunk only while it holds
  three segments or fewer, and two in the output beat. A start put back from
  the output beat leaves it empty, so it adds none. Those in flight at
  either end of the interval put ``B_f`` at most ``16 * M`` from the charged
  bytes of the picks.

The terms add up as shown below. The same terms with the two ends exchanged
bound ``n * w_f - B_f``.

=====================================  ===================
Term                                   Bytes
=====================================  ===================
Deficit at the start, above zero       ``2 * w_f + 8 * M``
Deficit at the end, below zero         ``4 * M``
TLPs between the pick and the link     ``16 * M``
``B_f - n * w_f`` at most              ``2 * w_f + 28 * M``
=====================================  ===================

The floor of ``-4 * M`` is not tight, because one source is never granted
in consecutive cycles and each class has only one source that reserves more
than 64 bytes.

Each grant pushes source, function and MPS into an eight-entry grant order
FIFO. ``ebl_tx_packer`` takes the request of the head source, builds the
header and rotates the payload from the address-aligned lines into TLP order.
``ebl_tx_beat`` queues segments in a six-entry queue and forms beats. One
entry is kept for a start put back from the output beat. A beat is formed
only when every segment it needs is queued. An MMIO completion
takes the first free start segment, ahead of queued requests at a TLP
boundary, when the completion credit gate is open.

At a link down the arbiter stops granting, because every function is in reset,
and the packer keeps taking the requests and payload of the grants already
given, so the pipeline drains. A function is marked stale from the first cycle
``link_up`` is low until its reset ends with the link up. The reset ends only
when none of its TLPs is left between the pick and the link, so a start found
marked was granted before the link down. The beat stage decides the fate of a
TLP where its start segment is offered. A start is withdrawn while the
``link_up`` input is low or its function is marked, and the rest of the TLP is
dropped with it, at one beat a cycle and without waiting for ``tx_ready``. A
TLP whose start was taken is finished. A start already known to be dropped in
segment 0 is never followed by another start in segment 1. A dropped write
pulses ``done`` with ``done_lost`` to its source. A dropped read pulses ``drop`` to the tag manager instead, which
retires its tag as at a function reset, so the source gets the answer it
expects for a read that has left. The accepted request of a marked function
gets no credit refund, since its reservation went with the cleared counters.
While the registered link is down, completions are taken from the MMIO target
and discarded.

A function is marked halted from the first cycle its registered BME is low
until BME is set and none of its TLPs is in flight. A halted function gets no
grant, so every TLP of it found halted was granted before the fall. The beat
stage looks up the halted mark together with the registered BME, so a
request start of the function is withdrawn as at a link down from the second
cycle after ``cfg_bme`` is first low. The mark is registered in the out stage
like the link-down mark, and ``tx_ready`` does not reach it. A mark that
arrives while a beat waits can drop segment 0 and leave a live start in
segment 1. That beat is then withdrawn, ``tx_valid`` falls, and the segment 1
start goes back to the head of the segment queue to open the next beat. A
start withdrawn on the live link gives its header credit, and the data
credits of a write, back to the counters. The refund is registered, reaches
the counters a cycle before the gates see it and so never adds to the gate
path.

The sources treat a withdrawn TLP as follows. ``ebl_dma_wr`` keeps a flag per
function that collects ``done_lost`` in done order and answers the write
SLVERR if any of its memory writes was withdrawn. A write still granting
memory writes is cut off as before, and an enable that falls while one of
its grants is in the pipeline is held until the cut-off is taken. The tag
manager retires and quarantines the tag of every dropped read, DMA and
internal alike. The walker ends a walk whose table read is answered as
flushed with the BME fault, and the command ring stops with a read error.
``ebl_inval_txwr`` sends a withdrawn WAIT status write again once BME is set,
and a fault record leaves its queue only when its write is accepted, so a
withdrawn record is written again. ``ebl_msix`` returns the vector of a
withdrawn message to the eligible set unless a later request already holds
it.

The checker ``ebl_tx_arb_chk`` asserts the following:

* the transmit stream holds while refused, except for a start withdrawn at a
  link down or for a halted function, and keeps the segment rules of the
  Eboli-HIF Unit Interfaces, section 2.2
* no request of a function starts in the cycle after its registered BME is
  low, the halted mark is set by a low BME and held while BME is low or a TLP
  of the function is in flight, and a halted function is never granted
* a start put back from the beat always finds room in the segment queue, and
  is put back only with the link up and the beat withdrawn
* grants go to ready functions with BME set and no reset, at most one a cycle
  and never to one source in consecutive cycles
* at most four grants of a source wait
* requests follow grants and match the grant order
* one data port moves at a time
* completions pass only an open gate
* no credit limit is exceeded
* deficits stay between -2^18 and 0x27FFF (twice the largest weight and eight
  refunds)
* a function out of credit is not picked while one in credit has work unless
  it holds a pass for the granted class
* the in-flight counts do not wrap
* no ready or grant is shown in any cycle of reset

3.13 DMA backlog and deadlines under load
-----------------------------------------

``ebl_dma_front`` holds back the AR and AW of a function whose DMA bytes wait
too long for the link. A function's backlog is the bytes of its accepted
requests not yet sent, counted in 64-byte blocks, and its limit is 256 blocks
(16 KB). The reads are counted in the front, raised by the acceptance and
lowered by the returns listed below. The writes are counted as two blocks for
each write line that the function holds in the write buffer
(``wline_rsv``), which is reserved at the AW handshake and freed when the
line's data has been sent or dropped. The rules for acceptance are given in
the Eboli-HIF Host Interface Specification, section 7.1.

The events that move the read count are listed below.

=====================  ===========================  ===============================================
Event                  Blocks                       Source
=====================  ===========================  ===============================================
Read accepted          ``2*(ARLEN+1) - ARADDR[6]``  AR handshake, not for a request in error
Memory read left       its chunk's blocks           ``sent_valid`` of the issue lists
Memory read dropped    its chunk's blocks           ``flush_valid`` of the issue lists
Read armed in error    what the read added          ``arm_error`` of the read engine
=====================  ===========================  ===============================================

The function and chunk blocks of a tag are kept in two RAMs of ``NUM_TAGS``
words, one for each return port, written at the tag's allocation, and the
blocks of a read in a flop table per read slot. A chunk covers the 64-byte
blocks of its range, and chunk edges lie on 128-byte boundaries, so the
chunks of a burst return exactly what its acceptance added. The returns are
looked up, registered and summed per function in three stages, so they reach
the count late and only on the safe side. The write blocks are registered with
the reservation of the same cycle, and a freed line is seen a cycle late. An
acceptance reaches the limit flags two cycles after the handshake. In the
cycle between, the function is held if its backlog is within one maximum
burst of the limit, so every acceptance finds the backlog, with the
acceptance before it, below 256 blocks, and the backlog stays below 320. The
accept path sees one registered flag per function.

The memory reads on each function's issue list are also counted in three
parts by the deadline ticks since their request's acceptance: less than one,
one, and two or more. A read is added by the age of its stamp when its tag
is allocated, a tick moves the parts up, and a return comes off the oldest
part first, because a function's memory reads leave its list in the order
they joined it. A function's writes are picked by the write engine one at a
time, and the front keeps the age of the picked write from the acceptance
stamp it is picked with. A function with a read in its oldest part, or whose
write is two ticks old while the write engine is still busy with it, accepts
nothing. Requests that wait for a walk or for read buffer space do not hold
their function, so a function held up by its table reads still accepts
requests (``test_table_read_timeout``). Together with the limit this bounds
the wait of every request, as derived below.

**Cause.** ``test_fairness_weights`` gives three functions the weights 512,
1,024 and 2,048, runs them at a link of 24 bytes a cycle with T = 8,192
cycles and MPS 256, and keeps 12 reads and 12 writes of 512 bytes open for
each. Without the backlog rules, and with the testbench master corrected so
that every function saturates, three writes of the weight-512 function were
answered SLVERR in the phase where reads and writes run together (seed 1).
The figures of that phase, a window of 30,000 cycles, are listed below.

==============================================  ==========================
Figure                                          Value
==============================================  ==========================
Raises of the deficits                          446
Charged bytes a cycle, all three functions      53.3 (446 raises of 3,584)
Share of the weight-512 function                14.29%, as due
Its charged bytes a cycle                       7.6
Part of them that were reads                    89%
Its write bytes a cycle                         0.8
First write answered SLVERR                     accepted at cycle 50,325,
                                                answered at 57,702
Requests answered SLVERR                        3 of 3,580
==============================================  ==========================

The share was met, so the link sharing did its part. The bytes accepted ahead
of one of its writes were the other open writes of the function, up to 5.5 KB,
and the reads, which leave the issue lists without waiting for them. At the
function's share of 7.6 bytes a cycle the writes ahead would leave in about
740 cycles. Its reads took 89% of the share, so they left at 0.8 bytes a
cycle instead, about 6,700 cycles, and the deadline falls between 7,168 and
8,192 cycles after the acceptance. The quotas at their reset values allow
more ahead, 8 KB of writes by WLINE_QUOTA and 64 requests of up to 4 KB by
DESC_QUOTA. A limit on bytes alone does not help. With the limit of 16 KB and
no age rule the same three writes were answered SLVERR at the same cycles,
because 12 open reads and 12 open writes of 512 bytes stay under it, and the
reads go on entering and leaving. With the age rule a younger request of
either kind waits while an older one waits at the link, and the phase gives
427 raises, the weight-512 function 14.27% of the bytes with 71% of them
reads, and none of its 3,448 requests answered SLVERR.

**Bound.** For a request *X* of function *f* whose translation is in the
TLB, the steps are these.

* **Source.** A write reaches the write engine when the writes of *f* ahead
  of it have finished, and a read reaches its issue list when it is
  reserved. A reservation can wait for the tags and blocks of the reads of
  *f* in flight, which are released at most *H* after their memory reads
  were sent.
* **Gate.** From two ticks after its acceptance, at least ``T/8`` and at
  most ``2T/8`` cycles later, *X* holds *f* whenever it is at its source.
  While it waits behind older requests of its kind, the oldest of them is at
  its source and holds *f*, except while a read waits for its reservation.
  So, apart from that wait, *f* accepts nothing until *X* has been sent, and
  no younger request of either kind can take its place.
* **Backlog.** The backlog of *f* is below 20,480 bytes, the limit and one
  maximum burst, at any time. *X* is sent once the backlog present when it
  last came to hold *f* has been sent.
* **Share.** By the bound of the Eboli-HIF Host Interface Specification,
  section 7.4, *f* sends at least ``n * w_f - 2 * w_f - 28 * M`` bytes in *n*
  raises, so ``n_f = ceil((20,480 + 2 * w_f + 28 * M) / w_f) + 1`` raises,
  one of them for the round under way, send the backlog. Each other function
  *g* with TLPs sends at most ``n * w_g + 2 * w_g + 28 * M`` in them, and the
  link carries charged bytes at *R* or more. The raises therefore take at
  most ``D = (n_f * W + 2 * W + 28 * M * N) / R`` cycles. A memory write of
  MPS bytes costs the most link time per charged byte among full TLPs, so
  *R* is their payload rate when no short write is sent.
* **Deadline.** *X* is sent by ``2T/8 + H + D`` after its acceptance, and a
  read needs its completion, at most *H* more. The deadline falls at eight
  ticks, no earlier than ``7T/8`` after the acceptance, so
  ``2T/8 + D + 2 * H <= 7T/8`` suffices, which is the bound of section 7.4
  of the specification.

The bound is loose by the ``28 * M`` terms of the link-sharing bound, which
cover the grant pipeline and the deficit swings. For
``test_fairness_weights`` (R 21.94 bytes a cycle, H 412 cycles) it asks for
about 23,500 cycles, and the case passes at 8,192. ``test_fairness_min_timeout`` sets the weights 512, 65,535 and 65,535,
for which the bound asks for 704,854 cycles at the weight-512 function
(``n_f`` 71, R 21.94 bytes a cycle, H 412 cycles), writes CPL_TIMEOUT to
704,856 and saturates the three functions for two timeouts. None of its
136,456 requests is answered SLVERR. The age rule holds a function whose
TLPs wait for credits that do not return, so such a function accepts nothing
more until its old TLP has been sent or answered at its deadline.

The checker ``ebl_dma_req_chk`` asserts the following for each function:

* an acceptance finds the backlog, with the acceptance before it, below the
  limit, and the backlog stays below the limit plus one maximum burst
* the read count never wraps, and the listed reads by age stay within it
* the read count is zero once the function has been idle for five cycles
* an old listed read or an old write holds the function, and while it is
  held ``dma_rd_avail`` and ``dma_wr_avail`` are low

4 Queues
========

The queues of the default build are listed below. All are ``ebl_sync_fifo``
in flops unless stated otherwise.

======================  ========================================  =============================
Unit                    Queue                                     Depth
======================  ========================================  =============================
``ebl_rx_parser``       Host requests (pair queue)                16, two pushes a cycle
``ebl_mmio``            Posted requests (lists, flops)            16, 4 per function
``ebl_mmio``            Non-posted requests (flops)               16
``ebl_mmio``            AXI AW and W                              2 each
``ebl_mmio``            Window reads per function (RAM)           2 each
``ebl_mmio``            Window read AR                            8
``ebl_mmio``            Doorbell index queue (RAM)                ``NF * 16`` rounded up to 2^n
``ebl_mmio``            Forwarded doorbells                       4
``ebl_msix``            Messages                                  4
``ebl_err_log``         Receive events (pair queue)               8, two pushes a cycle
``ebl_err_log``         Events of the other sources               4 each
``ebl_dma_req``         AR and AW skid buffers                    2 each
``ebl_dma_req``         Rejected reads, rejected writes           4 each
``ebl_dma_req``         Read heads, reserved read bursts          3, 2
``ebl_dma_req``         Read and write requests in grant order    4 each
``ebl_dma_req``         Write order (AW order for W)              16
``ebl_dma_req``         Write payload jobs, payload lines         8, 2
``ebl_dma_req``         Write faults                              4
``ebl_dma_req``         B responses (flops array)                 256, three pushes a cycle
``ebl_cpl_buf``         Bank write queues, per bank and lane      6 each, 16 queues
``ebl_cpl_buf``         Drain slots, chunks, R beats              4 each
``ebl_tlb``             Miss buffer (flops)                       16, 8 per function
``ebl_walker``          Transmit grants                           4
``ebl_walker``          Neighbour installs (flops array)          4 leaf lines
``ebl_inval``           Ring read requests, write requests        4 each
``ebl_inval``           Interrupts                                8
``ebl_inval``           Fault records per function (RAM)          4
``ebl_tx_arb``          Grant order                               8
``ebl_tx_arb``          Transmit segments                         6
======================  ========================================  =============================

5 RAMs
======

The RAM wrappers map an array whose depth is a multiple of 64 and whose size
exceeds 4,096 bits to tiles of the platform's macros when ``EBL_RAM_MACROS``
is defined, and to flops otherwise. A single-port array uses the 256 x 256 RAM
macro when its depth is a multiple of 256 and the 64 x 256 macro otherwise. A
1R1W array uses the 128 x 64 register file when its depth is a multiple of 128
and the 64 x 64 register file otherwise. Width is padded to whole tiles. Both
have one cycle of read latency, and the flop model of the 1R1W wrapper returns
the old word on a read of the address being written.

The RAMs of the default build are listed below with their tiles.

==============================  =======================  =====  ================================
RAM                             Words x bits             Ports  Tiles
==============================  =======================  =====  ================================
Read data banks (8)             256 x 512 each           1RW    16 of 256 x 256
Lane tag contexts (2)           640 x 121 each           1R1W   20 of 128 x 64
Retire tag context              640 x 16                 1R1W   5 of 128 x 64
Drain slot information          256 x 22                 1R1W   2 of 128 x 64
Drain next-tag links            512 x 9                  1R1W   4 of 128 x 64
Drain tag contexts              512 x 111                1R1W   8 of 128 x 64
Drain first-tag links           256 x 9                  1R1W   flops
Internal lines (2)              128 x 512 each           1R1W   16 of 128 x 64
Descriptor head                 256 x 84                 1R1W   4 of 128 x 64
Descriptor write information    256 x 24                 1R1W   2 of 128 x 64
Translation results (2)         256 x 45 each            1R1W   4 of 128 x 64
Lookup requests                 256 x 57                 1R1W   2 of 128 x 64
Read issue links                512 x 9                  1R1W   4 of 128 x 64
Backlog tag blocks (2)          512 x 10 each            1R1W   8 of 128 x 64
Read block lists (8)            256 x 8 each             1R1W   flops
Read issue information          512 x 71                 1R1W   8 of 128 x 64
Write lines (2 banks)           128 x 1024 each          1RW    16 of 64 x 256
MSI-X table                     1024 x 96                1R1W   16 of 128 x 64
Doorbell values                 1024 x 32                1R1W   8 of 128 x 64
Doorbell index queue            1024 x 10                1R1W   8 of 128 x 64
Error headers (6)               64 x 128 each            1R1W   12 of 64 x 64
Window read queues              128 x 153                1R1W   3 of 128 x 64
Command lines                   64 x 512                 1R1W   8 of 64 x 64
WAIT status                     64 x 99                  1R1W   2 of 64 x 64
Fault records                   256 x 73                 1R1W   4 of 128 x 64
==============================  =======================  =====  ================================

The MSI-X table, the doorbell RAMs and the error header RAMs are sized by
``NF`` rounded up to a power of two, so with ``NUM_VFS`` 0 they fall below the
limit and are flops. With ``RDBUF_BYTES`` 32768 each read data bank has 64
rows and maps to two 64 x 256 tiles. The TLB and context cache entries, the
walker caches, the tag state, the descriptor and line bitmaps, the read
slots and the B response queue are flops.

6 Synthesis
===========

``make synth`` synthesizes every unit and the whole block at the slow corner
of the 1,876 ps clock. Its setup and figures, and the paths that still miss
the clock, are given in the Eboli-HIF Synthesis Notes, sections 1 to 5.

7 Budgets
=========

The design is sized by the figures below. The deadlines that follow from the
tick are given in the Eboli-HIF Host Interface Specification, section 11.

====================================================  ===============================================
Item                                                  Figure
====================================================  ===============================================
Datapath                                              128 bytes at 533 MHz, 68.2 GB/s
Link                                                  63.0 GB/s at 32 GT/s x16 with 128b/130b coding
Read issue rate at link rate with 512-byte reads      one memory read per 4.3 cycles
Payload with 64-byte completions                      48.0 GB/s, 1.27 completions a cycle at 90%
Bytes in flight at 1.5 us plus 0.2 us internal        107 KB of the 128 KB buffer
Tags in flight for that at 512 bytes                  209 of 512
Sequential TLB-miss stream                            a 4 KB page every 35 cycles, four leaf lines
                                                      ahead cover 1,120 cycles against 800
====================================================  ===============================================
