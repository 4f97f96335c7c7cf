=====================================
Eboli-HIF Unit Interfaces
=====================================

1 Conventions
=============

Every unit runs on ``clk`` and resets synchronously on ``rst_n`` low. A
valid/ready pair transfers in a cycle where both are high, and valid, once
raised, is held with its payload stable until the transfer. A pulse is high for
one cycle and is never refused. Functions are numbered 0 (PF) to ``NUM_VFS``.
``NF`` is ``NUM_VFS + 1``. Types and widths are those of ``ebl_pkg``.

A TLP header is carried in a 128-bit header field and its payload in 512-bit
segments, with DWs and bytes placed as on the controller ports (Eboli-HIF
Host Interface Specification, section 3.1). Host memory lines and AXI data
use the little-endian byte order of the payload.

Every unit except the parser and the function manager has an output
``flr_ack[NF-1:0]``. It is raised for function *f* once the unit has retired
all of *f*'s work and returned *f*'s state to reset values while
``func.quiesce[f]`` is high, and held until quiesce falls. It must fall in the
cycle after quiesce falls, so the manager never takes a stale acknowledge.

2 Controller side
=================

2.1 Receive stream (``ebl_ctl_rx_if``)
--------------------------------------

The receive stream carries the controller's receive port, with the segment
rules and ``np_ready`` behaviour of the Eboli-HIF Host Interface
Specification, section 3.1. ``hdr[s]``, ``func[s]`` and ``bar[s]`` are valid
with ``sop[s]``, and ``last_dw[s]`` is valid with ``eop[s]``. A header-only
TLP occupies one segment with ``sop`` and ``eop`` set.

2.2 Transmit stream (``ebl_ctl_tx_if``)
---------------------------------------

The transmit stream has the receive stream's format without ``func``, ``bar``
and ``np_ready``. Up to two TLPs start and two end in one beat.

2.3 Credit limits (``ebl_fc_if``)
---------------------------------

Each class (posted, non-posted, completion) has an 8-bit header and a 12-bit
data credit limit from the controller, each with an infinite flag. The
credits-consumed counters and the rule by which a TLP fits are given in the
Eboli-HIF Host Interface Specification, section 3.2.

3 Function state (``ebl_func_if``)
==================================

The function manager registers ``cfg_*`` into ``link_up``, ``bme``, ``mps``,
``mrrs``, ``msix_en``, ``msix_mask`` and ``rid``. ``quiesce[f]`` rises on
``flr_req[f]`` and, for every function, when the link goes down. While it is
high every unit refuses new work of *f*, so AXI requests are answered SLVERR
and host requests are handled as at an unmapped offset. When all
``flr_ack`` rows are set for *f* and no host request of *f* is in flight
(section 5), the manager pulses ``flr_done[f]`` and
drops ``quiesce[f]`` in the same cycle.

4 Register bus (``ebl_reg_if``)
===============================

The MMIO target owns the bus and sends each register access to the unit that
``ebl_pkg::reg_owner`` names. ``req_addr`` is the BAR0 offset and ``req_be``
enables the bytes of one 32-bit register. PF global registers are reached
only with ``req_func`` 0. A request is taken in a cycle where ``req_valid``
and ``req_ready`` are both high. Every request taken is answered by exactly
one ``rsp_valid`` pulse, and answers come in the order the requests were
taken.

A write is answered in the cycle after it is taken. Its ``rsp_err`` comes
from the address decode and marks an offset that the unit does not
implement, so the answer never waits for the write's effect. A read is
answered one or more cycles after it is taken.

The target may send the next request to a unit in the cycle after a write
was taken, without waiting for its answer. After a read it sends nothing
more to that unit until the read's answer. A unit holds ``req_ready`` high in
every cycle in which no read of its own is unanswered, so that it takes
writes at one a cycle. A write that needs several cycles inside the unit,
such as a read-modify-write of a RAM word or of per-function state, is
pipelined with forwarding. Only a unit whose RAM port is shared with its own
traffic may lower ``req_ready`` outside a read, never in two cycles in a row,
and such a unit is named in this section. After ``rst_n`` a unit may keep
``req_ready`` low until its state is initialized, the error log for one
cycle and the MSI-X unit while it clears its table.

A unit applies its writes in the order taken, each within four cycles of
its take. A read taken after a write to the same unit returns the state
after that write. ``ebl_reg_bus_chk`` asserts the handshake, the answers and
the target's rule after a read on every unit bus.

The MSI-X unit shares its table's ports with its messages and its function
reset sweep. It lowers ``req_ready`` while a read is unanswered, in the cycle
after a message grant while an entry access waits for the table, and for one
cycle after a write-back has kept the sweep from the write port. Outside an
unanswered read it is never low in two consecutive cycles.

5 Host requests (``ebl_hreq_if``)
=================================

The parser sends every request TLP with the following fields:

* ``kind``, which is ``HREQ_MRD`` or ``HREQ_MWR``, or ``HREQ_NP_UR`` and
  ``HREQ_P_UR`` for types the block does not serve
* the decoded header and the raw header
* ``func`` and ``bar`` from the controller
* the first two payload DWs in ``data`` (payload DW 0 in ``data[31:0]``)

The function manager forwards it with ``region`` and ``offset`` filled in, and
``REGION_NONE`` for an unmapped BAR, offset or function. ``np_ready`` is driven
by the MMIO target and passed back to the controller.

Three further fields count the requests of each function in flight. The
function manager adds them up per function and holds a function reset until
its count is zero. The fields are listed below.

=================  =========  ==========================================================
Field              Driver     Meaning
=================  =========  ==========================================================
``seen[s]``        Parser     A TLP other than a completion starts in segment *s* of a
                              beat taken on the receive port, for function ``seen_func[s]``
``gone[s]``        Parser     Such a TLP ends in segment *s* and is not pushed, for
                              function ``gone_func[s]``
``done[0]``        MMIO       A request of function ``done_func[0]`` leaves the queues
``done[1]``        MMIO       A posted request of function ``done_func[1]`` is dropped
                              on arrival
=================  =========  ==========================================================

The fields of one direction are zero on the other port of the function
manager.

6 Completions into the buffer (``ebl_cpl_lane_if``)
====================================================

Lane *s* carries the part of a completion that was in segment *s* of a beat.
Every piece repeats the decoded header. ``piece`` numbers the segments of one
completion from 0, ``first`` and ``last`` mark its first and last piece, and
``last_dw`` is valid on the last piece. Piece *k* holds payload DWs
``16k`` to ``16k+15``. ``malformed`` on the last piece marks a completion whose
payload did not match its header. The parser logs it as malformed, and the
buffer retires its tag without a second event. Both lanes move together when
``ready`` is high. The buffer lowers ``ready`` while any bank write queue holds
more than one entry, because the beats already in the parser and the buffer's
input stages must still find room.

7 Error events (``ebl_err_ev_if``)
==================================

An event is a pulse with the function, the error code and the header to log.
It is never refused and never carries ``ERR_NONE``, and a source may raise one
every cycle. The logger has six ports, one per receive segment (``err0`` and
``err1`` of the parser), one for the MMIO target, one per completion lane and
one for the buffer's completion timeouts. It registers each event, updates
status and first-error capture in the next cycle, and counts an event that
finds its queue full as lost, so no source ever waits on logging.

8 Transmit sources (``ebl_tx_src_if``, ``ebl_tx_cpl_if``, ``ebl_tag_issue_if``)
================================================================================

A source raises ``rdy[f]`` while function *f* has a TLP ready. The arbiter
pulses ``gnt`` with ``gnt_func`` only for a function whose ``rdy`` is high in
that cycle, and never grants the same source in two consecutive cycles, so a
source updates ``rdy`` in the cycle after a grant. A source supplies one
request for every grant, in grant order, on the ``req_*`` valid/ready pair. At
most ``GNT_DEPTH`` grants of a source wait for their request.

``req_len`` counts DWs. A write carries its payload on ``data`` as 128-byte
lines aligned to the address, the first line being the one that holds
``req_addr``, with each byte in its address position, and ``data_last`` on the
final line. The payload may be offered before, with or after its request. The
packer rotates the payload into TLP order. ``done[i]`` pulses with the
request's ``req_cookie`` when the TLP's header beat is accepted by the
controller, or with ``done_lost[i]`` set when a write is dropped at a link
down or withdrawn at a BME fall. The dones of a source come in the order of its requests, lane 0 first
within a cycle. For every memory read accepted by the controller,
``ebl_tag_issue_if`` pulses ``valid`` with its tag. A dropped read gets no
done. Its tag is pulsed on ``drop`` instead, the tag manager retires it as at
a function reset, and the source sees the drop as that tag's answer.

A source keeps supplying the requests and payload of its grants while the
link is down or its function's BME is clear. The arbiter takes them in grant
order and drops every TLP granted before the link went down or BME fell that
has not started on the transmit stream. A source must not take a dropped
write for a sent one. It leaves a dropped message or record to be granted
again, or ends the work it belonged to.

MMIO completions bypass the round robin. The MMIO target offers one completion
at a time with its full header and at most two payload DWs (DW 0 in
``data[31:0]``).

9 DMA translation (``ebl_xlate_if``)
====================================

The DMA requester starts at most one lookup per cycle, and the TLB never
refuses one. Lane 0 answers the lookup started in cycle *t* in cycle *t+2*
with one of the results below.

=================  ==================================================================
Result             Meaning
=================  ==================================================================
``XLATE_HIT``      Frame, no-snoop and the function's epoch sampled in the compare
                   cycle *t+1*
``XLATE_FAULT``    A permission fault on a hit
``XLATE_PARK``     Parked on a walk
``XLATE_RETRY``    No room, look up again later
=================  ==================================================================

Lane 1 carries the later result of a parked lookup, ``XLATE_HIT`` or
``XLATE_FAULT``, with the epoch sampled in its delivery cycle. ``miss_full[f]``
is set while *f* holds ``MISS_CAP`` parked misses or the miss buffer is full,
and while one entry is free and *f* cannot take an internal tag
(``func_held[f]`` of ``ebl_walk_if``).
After ``cancel_valid`` for a descriptor, the TLB gives no result for it on
either lane from the next cycle on and frees its miss-buffer entry. A cancel
in the cycle of a lane-0 answer does not stop that answer, and the requester
drops it. While ``quiesce[f]`` is high no result for *f* appears on either
lane, and *f*'s parked misses are dropped in the first quiesce cycle.

10 Walks and contexts (``ebl_walk_if``, ``ebl_ctx_if``)
=======================================================

The TLB sends a walk for {function, PASID, page} when ``req_ready`` is high
and ``func_busy`` is clear for the function. ``func_busy[f]`` is a register,
set in the cycle after *f* has four demand walks open in the walker, parked
ones included, or after a walk that brings it to four is taken, and cleared at
most one cycle after the count falls below four.
``func_held[f]`` is set while *f* cannot take an internal tag (``func_full[f]``
a cycle earlier). Its ``req_valid`` is an offer that may fall without a
transfer. A walk of a function in reset is taken and
never answered. The walker answers each walk once with a fault code or the
leaf (size, frame of the page aligned to its size, read, write, no-snoop),
keyed by the request's function, PASID and page. A walk made stale by an
invalidation restarts inside the walker on a new tag and is never answered
with its old result. The TLB installs the leaf and wakes every parked lookup
whose page lies in the returned page.

A pulse with ``rsp_neighbour`` set answers no walk. It carries a checked leaf
of another page of a leaf line that a demand walk has used, never with a
fault, and the TLB installs it and wakes parked lookups of its page like a
walk result. Neighbour pulses go only in cycles without a walk answer, so
the demanded translation of a line is delivered before its neighbours. The
walker sends none for a function in a cycle with an invalidation or a reset
of that function, and the TLB drops one that meets an invalidation of its
function in its delivery or install cycle.

A context lookup started in cycle *t* is answered in *t+2*. An invalidation
and an install in scope of it in the same cycle leave no entry.

11 Invalidation and fence (``ebl_inv_if``, ``ebl_fence_if``)
============================================================

An invalidation is a pulse applied by the TLB, the context cache, the walker
and the DMA requester in the cycle it is valid. ``INV_RANGE`` covers the
naturally aligned ``2^order`` pages from ``vpn``. An entry of any size that
overlaps the range matches. An install in the same cycle is covered too.
``epoch[f]`` is the function's current epoch. It toggles together with an
invalidation of *f* and holds the new value from the next cycle.
``noncur_idle[f]`` is set while no request of *f* that was translated under
the other epoch is in flight.

12 Internal tags (``ebl_itag_if``, ``ebl_icpl_if``)
===================================================

The walker and the invalidation unit request a tag with the function and the
64-byte line address. The manager takes a request when a tag is free and the
function is below its cap, and ``gnt`` pulses with the tag two cycles later,
once its static context is written. ``gnt`` is given only in a cycle where
``req_valid`` is high and only if it stayed high since the take, and only
while the tag is not marked for a function reset. A tag whose grant is
withheld for either cause is cancelled on the retire lane (``RET_CANCEL``).
It is answered to no unit and returns to the pool without quarantine,
because no read was sent with it.

A request keeps its function, kind and address until it is granted or
withdrawn, and it is withdrawn by lowering ``req_valid`` before its grant. The
walker withdraws a request when, for its function, ``quiesce`` rises, ``bme``
falls (seen one cycle later through a register) or the full flag of the
request's kind rises, ``func_full`` for a demand request and ``func_pf_full``
for a prefetch request. The invalidation unit makes demand requests only. It
withdraws one when ``func_full`` or ``quiesce`` rises, or when its function's
command ring is disabled, stops on an error or has CMD_BASE, CMD_SIZE or
CMD_CTRL written.

``func_full[f]`` is set while *f* holds eight internal tags (``INT_TAG_CAP``),
quarantined ones included, and ``func_pf_full[f]`` while it holds seven or
more (``INT_TAG_PF_CAP``). A request with ``req_prefetch`` set is made only
while ``func_pf_full[f]`` is low, so the prefetches of *f* leave its last tag
to demand walks and ring reads. Both flags are also set while *f* holds at
least one tag and the pool has no tag to spare, because one free tag is kept
for every function that holds none. A tag taken but not yet granted is not
counted in either flag, and the manager holds back a request at the cap or the
reservation itself.

The user sends the read through its own transmit source with the granted tag
and a length of 16 DWs. Each granted tag is answered by exactly one
``ebl_icpl_if`` pulse with the line (byte *i* in ``data[8*i +: 8]``) or an
error status, unless the user has dropped it. A dropped tag is never
answered. A tag retired by timeout is answered ``ICPL_TIMEOUT`` and one
retired by a function reset ``ICPL_FLUSH``.

The deadline of a tag runs from its take, so it can pass while the read
still waits for its transmit grant. The manager and the users keep such a
read from leaving with the signals below.

=================  ========  ==============================================================
Signal             Driver    Meaning
=================  ========  ==============================================================
``due[i]``         manager   tag ``NUM_TAGS`` + *i* has reached its deadline or has a retire
                             pending or sent, selected by the low bits of the tag
``tx_gnt_valid``   user      a read was granted by the transmit arbiter two cycles before
``tx_gnt_tag``     user      the tag of that read
=================  ========  ==============================================================

A tag is never due when it is granted. A user registers ``due`` for the tag of
each read that waits for its transmit grant. It lowers its ready for that read
from the next cycle, so no read is granted after the first cycle in which its
tag shows due. Every transmit grant is reported two cycles after it, before
the controller can accept the read. The manager lists the tag from the report
until the controller accepts the read or the arbiter drops it at a link down
(``ebl_tag_issue_if``), and retires a listed tag only after that. A dropped
read's tag is retired and quarantined as at a function reset. The manager
picks the retire of an internal tag no earlier than three cycles after the tag
became pending, by which time a grant given before the user saw ``due`` has
been reported. A read still waiting when its tag's answer arrives is withdrawn
and never sent, and the user handles the answer as for a read that has left. A
granted read is sent, and its tag is answered after it leaves.

A drop tells the manager that the line is no longer wanted, and the user holds
the tag no longer. A user may drop a tag only while its read has not been
granted by the transmit arbiter and ``due`` is clear for the tag, because an
answer may already be on its way for a read that has left or a tag with a
retire pending or sent. Such a tag is kept until its answer, which the user
then ignores. A function reset's sweep retires every tag of the function, so
the answer comes soon. The manager passes a drop to the buffer on the retire
lane (``RET_STALE``) and keeps the tag outstanding. A later timeout or
function-reset retire of the tag, or its terminating completion, ends it
without an answer, with quarantine after a retire and without after a
completion. A user may also keep a tag whose line it no longer wants and
ignore its answer, as the walker does for a stale walk. The buffer returns
internal tags on ``release`` like DMA tags.

13 Read contexts (``ebl_rdctx_if``)
===================================

``open`` links a read slot at the tail of its AXI ID's order list in the cycle
the AR is accepted. ``ctx`` writes the static context of one tag per cycle
(function, slot, chunk index, byte offset of the chunk in the burst, byte
count, low address bits and block numbers in address order). The context
writes of one slot come in chunk order and are not interleaved with the DMA
context writes of another slot, because the drain follows the tag list built
in that order. Internal context writes may come between them. Consecutive
blocks of a chunk are in consecutive banks (bank is block number modulo 8).
``arm`` follows the last context write of a slot and gives its chunk count,
or, with ``arm_error``, answers the whole slot SLVERR without any tag.
``retire`` ends one tag with the given reason, and the buffer answers its
chunk SLVERR. ``RET_STALE`` and ``RET_CANCEL`` are used for internal tags only
and are described in section 12. A retire of a tag that the buffer releases in
the same cycle, or has released, is ignored. A timeout retire of a tag whose
terminating completion has arrived is ignored and logs nothing, while a
function-reset retire still answers that chunk SLVERR. The buffer raises the
completion-timeout event on its own logger port (``err_tmo``) when a timeout
retire ends a tag that is still waiting. The buffer returns a tag on
``release`` when its context is no longer needed. ``release_quarantine`` is
set if the tag was retired before its terminating completion arrived, except
for a cancelled tag. The terminating completion is the one that completed the
byte count, or one with UR or CA status. Blocks return on ``free`` and slots
on ``slot_free`` after the last R beat of the slot.

14 Faults and write order (``ebl_fault_if``, ``ebl_wr_order_if``)
=================================================================

The DMA requester reports one fault per faulted descriptor to the
invalidation unit. Per function it counts writes accepted at AW and writes
retired at the function's queue head (sent or answered SLVERR), in 16-bit
wrapping counters. A message that must follow the writes before it records
``accepted[f]`` when it is raised and waits until ``retired[f] - recorded`` is
not negative as a 16-bit signed value.
