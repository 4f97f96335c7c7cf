==========================================
Eboli-HIF Host Interface Specification
==========================================

1 Design
========

Eboli-HIF is the host interface of a PCIe Gen5 x16 compute card. It sits
between the transaction-layer application interface of a PCIe controller and
the GPU fabric. It serves one physical function (PF) and up to 63 SR-IOV
virtual functions (VFs).

Host requests arrive as TLPs, are checked by the receive parser and reach the
MMIO target. The target answers from the block's own registers, forwards the
GPU register window on a 64-bit AXI4 master, or coalesces doorbells. Engine DMA
enters on a 1,024-bit AXI4 slave with a 48-bit virtual address and a 20-bit
PASID. The address is translated through a per-function PASID table and a
four-level page table in host memory. The request is then split into TLPs for
the controller, and read completions are reassembled out of order before the
data is returned in order per AXI ID. Translation faults are written to a
fault ring in host memory. Software invalidates cached translations through a
per-function command ring, and a WAIT command reports when no TLP can use an
invalidated translation any longer. MSI-X messages signal fault records, WAIT
completions and requests from the GPU's interrupt port.

The block has one clock (``clk``, 533 MHz) and one synchronous active-low
reset (``rst_n``). Every port is synchronous to ``clk``.

2 Build parameters
==================

The parameters of the top module ``ebl_hif`` are listed below. Any other value
is not supported.

=================  ===========  ==================  =========================================
Parameter          Default      Legal values        Meaning
=================  ===========  ==================  =========================================
``NUM_VFS``        32           0 to 63             Number of VFs (functions 0 to NUM_VFS)
``TLB_ENTRIES``    64           32, 64, 128         TLB entries
``NUM_TAGS``       512          128, 512            DMA read tags
``RDBUF_BYTES``    131072       32768, 131072       Reassembly buffer size in bytes
=================  ===========  ==================  =========================================

``NUM_TAGS`` 128 is built with ``RDBUF_BYTES`` 32768, and 512 with 131072.
The shipped builds are the default and the builds with 0 and 63 VFs, with 32
and 128 TLB entries, and with 128 tags and a 32 KB buffer. The parameters
``NF``, ``BLK_NUM`` and ``BLK_ID_W`` are derived and must not be overridden.

The fixed sizes are given in the next table.

==========================  =======  ==========================================
Item                        Value    Note
==========================  =======  ==========================================
Internal tags               P        Tags ``NUM_TAGS`` to ``NUM_TAGS+P-1`` (section 11.3)
Internal tags per function  8        Quarantined tags included, except those of a link down (section 11.3)
DMA descriptors             256      Shared by reads and writes of all functions
Read order slots            256
Write order slots           256
Write data lines            256      128 bytes each
Parked TLB misses           16       At most 8 per function
Parallel walks              8        At most 4 per function
Upper-level cache           32       Entries
Leaf-line buffer            32       64-byte lines, at most 16 per function
Prefetch distance           4        Leaf lines ahead of a stream (section 5.1)
Context cache               128      Entries
MSI-X vectors               16       Per function
Doorbells                   16       Per function
==========================  =======  ==========================================

3 Ports
=======

3.1 Clock, reset and controller receive
---------------------------------------

Per-segment fields are packed segment-major, so segment *s* of ``rx_hdr`` is
``rx_hdr[128*s +: 128]``. The receive ports are listed below.

==================  =====  ======  ================================================
Port                Width  Dir     Description
==================  =====  ======  ================================================
``clk``             1      in      Clock, 533 MHz
``rst_n``           1      in      Synchronous reset, active low
``rx_valid``        1      in      Beat valid
``rx_ready``        1      out     Beat accepted when high with ``rx_valid``
``rx_sop``          2      in      A TLP starts in segment *s*
``rx_eop``          2      in      A TLP ends in segment *s*
``rx_last_dw``      8      in      Index of the last payload DW of segment *s*, 4 bits each
``rx_hdr``          256    in      TLP header of the TLP starting in segment *s*
``rx_func``         12     in      Target function of that TLP, 6 bits each
``rx_bar``          6      in      BAR hit of that TLP (0 to 5), 3 bits each
``rx_data``         1024   in      Payload, segment 0 in bits 511:0
``rx_np_ready``     1      out     New non-posted requests may be presented
==================  =====  ======  ================================================

A segment is active when ``rx_sop`` is set for it or a TLP that started
earlier has not ended. A TLP starts at a segment boundary. Its header travels
in the header field of its start segment and its payload starts at DW 0 of the
same segment, so a 64-byte completion fills one segment. Up to two TLPs start
and two end in one beat. Header DW *i* is in bits ``[32*i +: 32]`` of the
segment's header field with byte 0 of the DW in bits ``[31:24]``. Payload DW
*i* of a segment is in bits ``[32*i +: 32]`` of the segment and the byte at
the lowest address is in bits ``[7:0]`` of the DW. When ``rx_np_ready`` is low
the controller starts no further non-posted request. Up to four non-posted
requests that were already committed can still arrive and are accepted
without lowering ``rx_ready``. A received TLP that ``link_up`` falling leaves
unfinished is abandoned by the controller and dropped by the block.

``rx_ready`` is low in the following cases:

* during reset and in the first cycle after it
* while a completion arrives before the RAMs of the reassembly buffer are
  initialized
* while the MMIO target's store of 16 posted requests is full
* while a posted request of a function that already holds four waits for the
  oldest of them to leave (section 3.5)
* while a completion is held because a bank write queue of the reassembly
  buffer holds more than one of its entries, so that the beats already on
  their way still fit

Non-posted requests, read data and error logging never lower ``rx_ready``.
The GPU fabric must therefore accept MMIO writes without waiting for DMA read
data.

3.2 Controller transmit and credit limits
-----------------------------------------

The transmit stream has the receive stream's format. It is listed with the
credit limits below.

==================  =====  ======  ================================================
Port                Width  Dir     Description
==================  =====  ======  ================================================
``tx_valid``        1      out     Beat valid
``tx_ready``        1      in      Beat accepted when high with ``tx_valid``
``tx_sop``          2      out     A TLP starts in segment *s*
``tx_eop``          2      out     A TLP ends in segment *s*
``tx_last_dw``      8      out     Index of the last payload DW of segment *s*
``tx_hdr``          256    out     TLP header per segment
``tx_data``         1024   out     Payload
``fc_ph_limit``     8      in      Posted header credit limit
``fc_pd_limit``     12     in      Posted data credit limit
``fc_nph_limit``    8      in      Non-posted header credit limit
``fc_npd_limit``    12     in      Non-posted data credit limit
``fc_cplh_limit``   8      in      Completion header credit limit
``fc_cpld_limit``   12     in      Completion data credit limit
``fc_*_inf``        1      in      The matching limit is infinite
==================  =====  ======  ================================================

The block keeps a credits-consumed counter per limit, cleared by reset and
when ``link_up`` rises. A TLP is sent only when it fits every limit of its
class. A TLP that consumes *n* credits of a counter of width *w* fits when
``(limit - (consumed + n)) mod 2^w`` is at most ``2^(w-1)``. A TLP consumes
one header credit and ``ceil(payload bytes / 16)`` data credits. A memory
read consumes no data credits. The controller never has to stall a TLP for
credits. ``tx_ready`` may still be low for other reasons.

The gate of a class opens when two TLPs of the largest size of that class fit.
When fewer than two fit but one does, one TLP is sent and the class is blocked
until its credits have been charged, so a receiver that advertises room for a
single maximum TLP is still served.

No TLP starts while ``link_up`` is low. A beat in which a segment starts a TLP
is offered only in a cycle in which ``link_up`` is high. When ``link_up`` is
low in a cycle in which such a beat waits for ``tx_ready``, the start is
withdrawn in that cycle. If segment 0 starts a TLP, ``tx_valid`` falls. If
segment 0 continues a TLP that has already started, ``tx_sop[1]`` and
``tx_eop[1]`` clear. A request start of a function whose BME has fallen is
withdrawn from a waiting beat in the same way (section 9). When segment 0
loses its start and segment 1 starts another TLP, ``tx_valid`` falls and that
TLP is offered again in a later beat. These are the only cases in which a
beat changes before it is taken. A TLP whose first beat has been taken is
always finished. Its
remaining beats follow whatever the level of ``link_up``, and the controller
must take them and discard them while the link is down. The controller
presents the credit limits of the new link no later than the cycle in which
``link_up`` rises.

3.3 Function state, function reset and errors
---------------------------------------------

Per-function fields are packed function-major, so function *f* of ``cfg_mps``
is ``cfg_mps[3*f +: 3]``. ``NF`` is ``NUM_VFS + 1``. The function state and
error ports are listed below.

===================  =======  ======  ==============================================
Port                 Width    Dir     Description
===================  =======  ======  ==============================================
``link_up``          1        in      Link is up
``cfg_bme``          NF       in      Bus master enable per function
``cfg_mps``          3 x NF   in      Max payload size code (128 << code bytes)
``cfg_mrrs``         3 x NF   in      Max read request size code (128 << code bytes)
``cfg_msix_en``      NF       in      MSI-X enable per function
``cfg_msix_mask``    NF       in      MSI-X function mask per function
``cfg_rid``          16 x NF  in      Requester ID per function
``flr_req``          NF       in      Function-level reset request, one-cycle pulse
``flr_done``         NF       out     Function-level reset complete, one-cycle pulse
``err_valid``        1        out     Error event valid
``err_ready``        1        in      Error event accepted
``err_func``         6        out     Function the error is logged against
``err_code``         5        out     Error code (section 10)
``err_hdr``          128      out     Header of the TLP that caused the error
===================  =======  ======  ==============================================

3.4 Engine DMA slave
--------------------

The DMA slave is an AXI4 slave with the standard channel timing. Its ports are
listed below.

=====================  =====  ======  ============================================
Port                   Width  Dir     Description
=====================  =====  ======  ============================================
``s_axi_ar*``          \-     in      ``arid`` 8, ``araddr`` 48, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2, ``aruser`` 26
``s_axi_arready``      1      out
``s_axi_r*``           \-     out     ``rid`` 8, ``rdata`` 1024, ``rresp`` 2, ``rlast`` 1
``s_axi_rready``       1      in
``s_axi_aw*``          \-     in      ``awid`` 8, ``awaddr`` 48, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2, ``awuser`` 26
``s_axi_awready``      1      out
``s_axi_w*``           \-     in      ``wdata`` 1024, ``wstrb`` 128, ``wlast`` 1
``s_axi_wready``       1      out
``s_axi_b*``           \-     out     ``bid`` 8, ``bresp`` 2
``s_axi_bready``       1      in
``dma_rd_avail``       NF     out     Function can accept another read burst
``dma_wr_avail``       NF     out     Function can accept another write burst
=====================  =====  ======  ============================================

``AxUSER`` carries ``{function[5:0], PASID[19:0]}``. Bursts are INCR with
``AxSIZE`` 7 (128 bytes a beat) and 1 to 32 beats that stay inside one 4 KB
page. ``dma_rd_avail[f]`` is low when function *f* could not accept a maximum
read burst, because it has no descriptor within its quota or no read slot is
free. ``dma_wr_avail[f]`` is low when it could not accept a maximum write
burst, because it has no descriptor within its quota, no write slot is free,
or fewer than 32 write lines are free within its quota. A request that arrives
anyway waits at the port. The AR or AW handshake is the acceptance, and the
request is stamped in that cycle. In a cycle where a request of *f* is on the
channel, ``dma_rd_avail[f]`` or ``dma_wr_avail[f]`` is low unless *f* has room
for two more maximum bursts. The conditions for acceptance are given in
section 7.1.

3.5 MMIO master and interrupt request
-------------------------------------

The MMIO master issues single-beat AXI4 transactions of up to 8 bytes. Its
ports and the interrupt request port are listed below.

=====================  =====  ======  ============================================
Port                   Width  Dir     Description
=====================  =====  ======  ============================================
``m_axi_aw*``          \-     out     ``awid`` 7, ``awaddr`` 17, ``awsize`` 3, ``awuser`` 6
``m_axi_awready``      1      in
``m_axi_w*``           \-     out     ``wdata`` 64, ``wstrb`` 8, ``wlast`` 1
``m_axi_wready``       1      in
``m_axi_b*``           \-     in      ``bid`` 7, ``bresp`` 2
``m_axi_bready``       1      out
``m_axi_ar*``          \-     out     ``arid`` 7, ``araddr`` 17, ``arsize`` 3, ``aruser`` 6
``m_axi_arready``      1      in
``m_axi_r*``           \-     in      ``rid`` 7, ``rdata`` 64, ``rresp`` 2, ``rlast`` 1
``m_axi_rready``       1      out
``irq_valid``          1      in      Interrupt request valid
``irq_ready``          1      out     Interrupt request accepted
``irq_func``           6      in      Function of the request
``irq_vector``         4      in      MSI-X vector of the request
=====================  =====  ======  ============================================

``AxUSER`` carries the function *f* of the request. ``AxID`` is ``{f, i}``
with *f* in bits 6:1 and the ID index *i* in bit 0. Window writes and
forwarded doorbells use ``AWID`` ``{f, 0}``, so the B responses of one
function return in issue order. Window reads use ``ARID`` ``{f, 0}`` and
``{f, 1}``, each for at most one read at a time. For a window access
``AxADDR`` is the BAR0 offset of the request (section 4.1). ``AxSIZE`` is 2
for one DW and 3 for two, and data and ``WSTRB`` sit in the byte lanes that
the address selects, as AXI4 places them. Address 0x10000 plus ``4*i`` is
doorbell *i*. ``AxLEN`` is always 0 and the AXI burst type INCR is
implied. ``bready`` and ``rready`` are high outside reset. R responses of
different IDs may return in any order.

Up to eight window reads are tracked at a time, at most two per function. A
read that timed out is no longer tracked, but its ID stays held, so a function
never has more than two reads outstanding on the master.

The MMIO target keeps the posted requests of each function in arrival order,
in a store of 16 shared by all functions, and a function holds at most four of
them. Non-posted requests are kept in the same way, in a second store of 16
with no limit per function. A non-posted request can leave once it is the
oldest non-posted request of its function and the posted requests of its
function that arrived before it have left. In each cycle one request leaves,
picked in turn among the functions whose oldest posted request can leave,
alternating with a pick in turn among those whose oldest non-posted request
can leave, so a request that cannot leave holds back only its own function.
The store of non-posted requests is shared, and ``rx_np_ready`` is
registered and low while six or more requests are stored (section 3.1).
Register writes can leave at one DW a cycle, also when they all go to one
register unit, and a unit that lowers its bus ready (Eboli-HIF Unit
Interfaces, section 4) takes them at least every second cycle. A register
write leaves without waiting for the register to be written.

The oldest stored non-posted request of a function ages by one in every cycle
in which a posted request of its function that arrived before it is still
stored and six or more non-posted requests are stored. Its age starts at zero
when it arrives. When the age reaches 256 the function is marked held.
While it is marked, its oldest non-posted request that waits for an earlier
posted request is answered without being performed, at most one such answer a
cycle through the non-posted pick. A read is answered with a CA completion and
logged as CA_SENT. A request of an unsupported type or to an unmapped offset
is answered UR and logged as UR_REQUEST as before. The mark clears when a
non-posted request of the function leaves the store without such an answer,
and at the function's reset.

A posted request of a function that holds four waits until the oldest of them
leaves.
If that one is a window write that waits for a B response (below) for 256
cycles, the waiting request is dropped. Every further posted request that
finds the function holding four behind such a write is then dropped at once,
until the function holds none. These drops are logged as one WIN_WR_TIMEOUT
event with a header of zeros, and drops before that event is sent are merged
into it. A function whose GPU unit stops answering therefore holds back the
receive port for at most 256 cycles each time its posted requests have all
left.

A window read leaves the non-posted store as soon as it can leave (above). It
then waits in its function's own queue of two entries until the function has
a free read ID, a tracking slot is free and the earlier writes of its
function have their B responses. The earlier writes are the window writes of
the function taken before the read, and the forwards of the doorbells of the
function that were written and not yet forwarded when the read arrived. The
read may also wait for window writes and doorbell forwards of its function
that were issued after it arrived and before the last of those forwards was
issued. Posted requests are never held behind a window read, so a read
waiting in its own queue holds back no request of its own function or of
another. The completion of a window read is sent when its data returns,
so completions of window reads of different IDs may leave in any order.

A window read times out when it has no R response WIN_TIMEOUT cycles after it
took its ID, which is a few cycles after it left the non-posted store if an ID
and a slot were free. A write of WIN_TIMEOUT applies to reads that take their
ID after it. A read that times out is answered with a CA completion, logged as
CA_SENT, and frees its tracking slot. Its ID stays held until the late R
response arrives, which is then dropped without an event. A read whose R
response arrives in the cycle of its timeout takes the response.

A window read is answered CA at once, and logged as CA_SENT, in the
following cases:

* both read IDs of its function are held by reads that timed out or were
  dropped by a function reset
* its function's own queue is full
* its function has given-up writes (below)

Reads still waiting in the own queue when both IDs become held are answered CA
in the same way. A function reset drops the function's queued reads and frees
its tracking slots without completions, and its IDs in use stay held until
their R responses arrive.

At most 16 window writes and doorbell forwards of one function are without a
B response. A doorbell takes its place among the 16 when it is picked for
forwarding, and the doorbells of a function are picked, in turn among the
functions, only while the function has a free place. A further window write
of the function waits as the oldest posted request of its function, and a
further doorbell waits unpicked, until one is answered or the writes time
out. A window write leaves the last free place to a doorbell of its function
that waits to be picked.

The writes of a function time out when the oldest of them has had no B
response for WIN_TIMEOUT cycles, counted from its issue or from the function's
previous B response, whichever is later. The timeout is counted in ticks of
WIN_TIMEOUT/8 cycles, so it ends 2 to WIN_TIMEOUT/8 + 1 cycles after
WIN_TIMEOUT cycles from that point. A write of WIN_TIMEOUT restarts the tick
at once with the new period, and ticks already counted are kept. At the
timeout every write of the function without a B response is given up, because
their responses would follow the missing one on the same ID. One
WIN_WR_TIMEOUT event is logged against the function, with a header of zeros,
and every window read waiting in the function's own queue is answered CA and
logged as CA_SENT.

Until the B responses of all its given-up writes have arrived, the function's
window writes are dropped and logged as WIN_WR_TIMEOUT with their headers. Its
doorbell forwards are dropped without an event, and its window reads are
answered CA at once. These late B responses are dropped without an event. Once
the last one has arrived, the function's writes and reads are served as usual
again. A function reset waits for the B responses of the function's writes
that have not been given up, so it ends within the write timeout even when the
GPU unit does not answer. Given-up writes stay counted through the reset, so
the function's window writes after the reset are dropped until their late
responses arrive. A function whose writes are not answered holds back neither
the doorbell forwards nor the non-posted requests of other functions.

3.6 Behaviour in reset
----------------------

While ``rst_n`` is low, ``rx_ready``, ``rx_np_ready``, ``s_axi_arready``,
``s_axi_awready``, ``s_axi_wready`` and ``irq_ready`` are low and no valid
output is asserted, from the first cycle of reset. After reset ``irq_ready``
stays low until the MSI-X tables are initialized (1,024 cycles in the default
build). ``rx_ready`` rises one cycle after reset, and a host request to a
register or table that is still being initialized waits inside the block until
it can be served. After reset every DMA and internal tag is quarantined
(section 11), and ``s_axi_arready`` and ``s_axi_awready`` stay low until that
quarantine ends. A transfer offered in the first cycle after these conditions
end is accepted. The AXI partners on ``s_axi_*`` and ``m_axi_*`` are reset
with ``rst_n``. The controller keeps running across it (section 9).

4 Memory map
============

4.1 BARs
--------

Each function decodes two BARs, using the controller's BAR hit and target
function. The table gives the regions.

=====  ===================  ==============================================
BAR    Offset               Target
=====  ===================  ==============================================
0      0x0000 to 0x0FFF     Block registers of the function
0      0x1000 to 0x10FF     MSI-X table, 16 vectors of 16 bytes
0      0x1800 to 0x1807     MSI-X pending-bit array
0      0x2000 to 0xFFFF     GPU register window on the MMIO master
2      0x000 to 0x03F       Doorbells 0 to 15, 32 bits each
=====  ===================  ==============================================

BAR0 is 64 KB and BAR2 4 KB, so the offset is the address modulo the BAR size.
Every other offset, every other BAR, and every function above ``NUM_VFS`` is
unmapped, and so is an offset of the block registers that no register names.
A function reaches only its own registers, table, window and doorbells. A
memory read of an unmapped offset is answered with a UR completion and a
write to one is dropped, both logged (section 10).

A host request to a block register, the MSI-X table or the pending-bit array
must be one or two DWs inside one aligned 8-byte word. A larger read is
answered with a CA completion and a larger write is dropped, both logged. A
two-DW access reaches the two 32-bit registers of that word. A two-DW read
with either DW unmapped is answered UR, and a two-DW write writes its mapped
DW and is logged as UNMAPPED_WR. Window accesses follow the same size rule
and are forwarded with their byte enables as ``WSTRB``. Reserved bits read as
zero and ignore writes.

4.2 Function registers
----------------------

Every function has its own copy of the registers below. Offsets are in BAR0.

=======  ==================  =======  ============  ========================================================
Offset   Name                Access   Reset         Fields and side effects
=======  ==================  =======  ============  ========================================================
0x000    FUNC_ID             RO       \-            [5:0] function number, [13:8] NUM_VFS, [31:16] version 0x0100
0x010    ERR_STATUS          RW1C     0             One bit per error code (bit *n* for code *n*)
0x014    ERR_FIRST           RO       0             [4:0] code of the first error, [31] valid
0x018    ERR_LOST            RW1C     0             [0] an event was not sent on ``err_*`` because its queue was full
0x020    ERR_HDR0 to HDR3    RO       0             Header DWs 0 to 3 of the first error
0x040    DMA_STATUS          RO       \-            [8:0] descriptors held, [18:9] DMA tags held, [27:19] write lines reserved, [28] function in reset, [29] reset quarantine active, [30] function idle
0x100    PASID_BASE_LO       RW       0             [31:12] PASID table address bits 31:12, [11:0] read as 0
0x104    PASID_BASE_HI       RW       0             PASID table address bits 63:32
0x108    PASID_SIZE          RW       0             [4:0] log2 of the number of PASID-table entries, above 20 acts as 20
0x200    CMD_BASE_LO         RW       0             [31:6] command ring address bits 31:6
0x204    CMD_BASE_HI         RW       0             Command ring address bits 63:32
0x208    CMD_SIZE            RW       2             [3:0] log2 of the number of 16-byte commands, clamped to 2 to 12
0x20C    CMD_HEAD            RO       0             [11:0] index of the next command to be completed
0x210    CMD_TAIL            RW       0             [11:0] index one past the last command written by software
0x214    CMD_STATUS          RW1C     0             [0] error, [3:1] error kind (RO), [8] parked (RO)
0x218    CMD_CTRL            RW       0             [0] ring enable
0x300    FLT_BASE_LO         RW       0             [31:6] fault ring address bits 31:6
0x304    FLT_BASE_HI         RW       0             Fault ring address bits 63:32
0x308    FLT_SIZE            RW       2             [3:0] log2 of the number of 16-byte records, clamped to 2 to 12
0x30C    FLT_HEAD            RW       0             [11:0] index of the next record software will read
0x310    FLT_TAIL            RO       0             [11:0] index of the next record the block will write
0x314    FLT_STATUS          RW1C     0             [0] overflow, a record was dropped
0x318    FLT_CTRL            RW       0             [0] ring enable, [1] interrupt enable, [11:8] MSI-X vector
=======  ==================  =======  ============  ========================================================

ERR_FIRST and the header registers capture the first error logged while
ERR_FIRST is not valid. Clearing the ERR_STATUS bit of the captured code
clears ERR_FIRST, so the next error is captured. While CMD_CTRL is clear,
CMD_HEAD reads 0 and no command is fetched. The command ring holds up to
``2^CMD_SIZE - 1`` commands and the fault ring up to ``2^FLT_SIZE - 1``
records. Ring indices wrap at ``2^SIZE``.

4.3 PF global registers
-----------------------

Function 0 also sees the global registers below. A VF access to offsets
0x800 to 0xFFF is unmapped.

===================  ==============  =======  ================  =============================================
Offset               Name            Access   Reset             Fields and side effects
===================  ==============  =======  ================  =============================================
0x800                CPL_TIMEOUT     RW       0x0001_0000       [31:0] completion timeout T in cycles, [2:0] read as 0
0x804                GLOBAL_STATUS   RO       \-                [0] link up, [1] a function reset is in progress, [2] MMIO master busy
0x808                WIN_TIMEOUT     RW       0x0001_0000       [31:0] window read and write timeout in cycles (section 3.5), [2:0] read as 0
0x900 + 4*f          DRR_WEIGHT      RW       512               [15:0] quantum of function *f* in bytes, 64 to 65535
0xA00 + 4*f          TAG_QUOTA       RW       NUM_TAGS/4        [9:0] DMA tags function *f* may hold, 32 to NUM_TAGS
0xB00 + 4*f          BLK_QUOTA       RW       BLK_NUM/4         [11:0] 64-byte buffer blocks, 64 to BLK_NUM
0xC00 + 4*f          DESC_QUOTA      RW       64                [8:0] descriptors, 1 to 256
0xD00 + 4*f          WLINE_QUOTA     RW       64                [8:0] 128-byte write lines, 32 to 256
===================  ==============  =======  ================  =============================================

A quota or weight is clamped to its range when written and reads back clamped.
The clamp applies to the field after the byte enables are applied, so reserved
bits never reach it. PASID_SIZE reads back the value written, and CMD_SIZE
and FLT_SIZE read back their clamped value. Registers of a function above
``NUM_VFS`` in the global ranges are unmapped. CPL_TIMEOUT and WIN_TIMEOUT
values below 0x400 act as 0x400. Section 11 gives the effect of a write of
CPL_TIMEOUT. The global registers are reset by ``rst_n`` only, not by
a function-level reset of the PF.

4.4 MSI-X table and pending bits
--------------------------------

Vector *v* of a function occupies BAR0 offset ``0x1000 + 16*v`` in the PCIe
MSI-X table format. Its four DWs are the message address low (bits 1:0 read as
0), the message address high, the message data and the vector control, whose
bit 0 is the mask and is set by reset. The pending-bit array at 0x1800 holds
bit *v* for vector *v* and is read-only.

A vector is pending from an interrupt request until its message is granted
the transmit path, which is before the message leaves the block. A request
taken after that grant makes the vector pending again and is sent as a
message of its own, even when the earlier message has not yet left. While
``cfg_msix_en[f]`` is clear or ``cfg_msix_mask[f]`` is set, requests leave
their vectors pending, and the messages are sent once the function is enabled
and unmasked.

4.5 Doorbells
-------------

Doorbell *i* of a function is the 32-bit register at BAR2 offset ``4*i``. A
write stores the value and marks the doorbell dirty. Each dirty doorbell is
forwarded once on the MMIO master, as a 4-byte write of its latest value with
the address, user and ID bits of section 3.5. The doorbell is clean again
when the forwarding starts. Writes that arrive before then are merged into
the forward, so the GPU sees the last value written. A doorbell write is one
DW, or two DWs inside an aligned 8-byte word that write doorbells *i* and
*i+1*, and each DW must enable all four bytes. A doorbell write with some but
not all bytes of a DW enabled is dropped and logged as UNMAPPED_WR. A larger
doorbell write is dropped and logged as CA_SENT. A doorbell read returns 0.

5 Translation tables
====================

5.1 Walk
--------

Every DMA address is translated. The walk of a 48-bit virtual address *va*
for function *f* and PASID *p* reads:

1. The PASID-table entry at ``PASID_BASE + 8*p``. A PASID at or above
   ``2^PASID_SIZE`` faults with PASID_RANGE before any read.
2. The level-4 entry at ``root + 8*va[47:39]``, then level 3 at
   ``table + 8*va[38:30]``, level 2 at ``8*va[29:21]`` and level 1 at
   ``8*va[20:12]``, where *table* is the address in the entry read before.

Each read is an aligned 64-byte line (16 DWs) read with a memory read TLP of
the function, attribute bits 0. A level-2 leaf maps a 2 MB page and a level-1
leaf a 4 KB page, or a 64 KB page when its SIZE64K bit is set. Software keeps
the 16 level-1 entries of a 64 KB page identical.

When a demand walk uses a level-1 line, because its read returns or because
the line is already held by the block, the demanded translation is installed
in the TLB first. The other leaves of the line that pass every check are
installed after it, one per cycle, under the same function and PASID. A 64 KB
leaf of the line is skipped when the demanded page is itself a 64 KB page,
because it maps the same page. An invalidation of the function drops every
such install not yet made, and no install of the function is made in the
invalidation cycle.

Two demanded lines in a row of one function and PASID start a stream, and
the block then reads up to four lines ahead of the last demanded line. At
least four streams are followed at once. A stream crosses into the next
level-1 table through the upper-level cache.

5.2 Entry formats
-----------------

PASID-table entries and page-table entries are 64 bits, little-endian in
host memory. The bits are given below.

=======  ==========  ======================================================
Bits     Name        Meaning
=======  ==========  ======================================================
0        V           Entry valid
1        LEAF        Entry maps a page (page-table entries only)
2        R           Reads allowed (leaves only)
3        W           Writes allowed (leaves only)
4        NS          Send the DMA with the no-snoop attribute (leaves only)
5        SIZE64K     64 KB page (level-1 leaves only)
11:6     \-          Reserved, must be 0
51:12    ADDR        Next table or page frame address bits 51:12
63:52    \-          Reserved, must be 0
=======  ==========  ======================================================

In a PASID-table entry bits 11:1 are reserved as well. In a table pointer
(V set, LEAF clear) bits 5:2 are reserved. In a 2 MB leaf address bits 20:12
and the SIZE64K bit are reserved, and in a 64 KB leaf address bits 15:12. A
set reserved bit is a fault.

The checks are made in the order below.

1. BME.
2. The PASID range.
3. The PASID-table entry, V and then the reserved bits.
4. For each table entry, V, the reserved bits common to every entry, a leaf
   at level 4 or 3 or a table pointer at level 1 (LEVEL), and then the
   reserved bits of the entry's kind.
5. Permission, against the access.

5.3 Translation faults
----------------------

A fault answers the DMA request with SLVERR and writes a fault record
(section 6.3). It is not a PCIe error. The fault codes are listed below.

====  ===============  ========================================================
Code  Name             Cause
====  ===============  ========================================================
1     PASID_RANGE      PASID at or above ``2^PASID_SIZE``
2     PASID_INV        PASID-table entry with V clear
3     PASID_RSVD       PASID-table entry with a reserved bit set
4     PTE_INV          Page-table entry with V clear
5     PTE_RSVD         Page-table entry with a reserved bit set
6     LEVEL            Leaf at level 4 or 3, or table pointer at level 1
7     PERM_R           Read of a page without R
8     PERM_W           Write to a page without W
9     READ_ERR         A table read ended in UR, CA, poisoned data, a bad completion or a timeout
10    BME              Bus master enable clear when a table read was needed
====  ===============  ========================================================

A page-table entry of a leaf line is checked when an access uses it or when
it is installed as a neighbour of the demanded entry. An entry that fails a
check is never installed, so a bad entry in a prefetched line faults only
the accesses to its own page.

6 Command ring and fault ring
=============================

6.1 Commands
------------

A command is 16 bytes. The block fetches commands in aligned 64-byte lines,
four commands a line, and executes the commands of one function in order.
Rings with work are served in turn, and no fetch latency is given. The
command fields are given below.

=====  ========  ================================================================
DW     Bits      Field
=====  ========  ================================================================
0      3:0       Opcode: 1 INV_PASID, 2 INV_RANGE, 3 INV_FUNC, 4 WAIT
0      4         Interrupt after completion (WAIT only)
0      7:5       Reserved
0      11:8      MSI-X vector (WAIT only)
0      31:12     PASID (INV_PASID, INV_RANGE)
1      5:0       Order, the range covers ``2^order`` pages (INV_RANGE)
1      31:0      Status value written on completion (WAIT, replaces the order field)
2, 3   63:0      First page address (INV_RANGE, bits 11:0 zero) or status address (WAIT, bits 1:0 zero)
=====  ========  ================================================================

An INV_RANGE address must be aligned to the range. The commands act as
follows.

* INV_PASID removes every cached translation, upper-level entry, leaf line
  and context of the function and PASID.
* INV_RANGE removes every cached translation of the function and PASID whose
  page overlaps the range, and every upper-level entry and leaf line that
  covers it.
* INV_FUNC removes everything cached for the function.
* WAIT completes when no TLP can any longer use a translation removed by an
  earlier command of the ring. It then writes the status value to the status
  address and, once that write has been accepted by the controller, raises
  the MSI-X vector if the interrupt bit is set.

Fields that a command does not use are ignored. DW0 bits 7:5 are reserved
in every command, and for INV_RANGE also DW1 bits 31:6 and address bits
63:48. A command error stops the ring with the CMD_STATUS error bit set and the
error kind in bits 3:1, and CMD_HEAD then points at the failing command. The
kinds are listed below in the order in which they are checked.

====  ============  =============================================================
Kind  Name          Cause
====  ============  =============================================================
1     Opcode        Unknown opcode
2     Reserved bit  A reserved bit is set
3     Read error    The command-line read failed
4     Range         INV_RANGE address bits 11:0 set, order above 36 or a first
                    page not aligned to the range, or WAIT address bits 1:0 set
====  ============  =============================================================

Clearing the error resumes the ring at CMD_HEAD and reads the command line
again. Writes of CMD_BASE, CMD_SIZE or CMD_CTRL also discard a fetched line,
and software changes BASE and SIZE only while the ring is disabled. Disabling
a ring returns CMD_HEAD to 0 and drops its queued and parked work. CMD_TAIL
and FLT_HEAD writes are masked to the ring size. A ring whose function has BME
clear neither fetches nor executes.

6.2 Completion fence
--------------------

Each function has a current epoch bit. A DMA request takes the epoch of the
cycle in which its translation was looked up, or in which a walk result was
delivered to it. It is counted under that epoch until its last TLP has been
accepted by the controller or it has been answered. An invalidation of a
function removes its entries and flips its epoch in the same cycle, and may
start only when no request of the function is counted under the epoch it
will make current. A WAIT completes when no request of the function is
counted under the non-current epoch. A ring whose next command must wait is
parked, and the other rings are served meanwhile. A walk in flight that an
invalidation covers is restarted and never installs its old result.

The cycle relations are these. A lookup samples the registered epoch in its
compare cycle *s*, and a parked request woken by a walk samples it in its
delivery cycle. The DMA requester counts the request two cycles later, and a
request retired before then is never counted. After an epoch flip in cycle
*f*, no idle flag is trusted before cycle *f+4*. A write leaves its count when
its last memory write has been accepted by the controller. A read leaves its
count only when the buffer has released every tag of it, because a posted
WAIT status write may pass a memory read on the link. An invalidation and a
walk install in the same cycle leave no entry, and requests woken in that
cycle keep the old epoch.

6.3 Fault records
-----------------

A fault record is 16 bytes, written with one memory write of 4 DWs to
``FLT_BASE + 16*FLT_TAIL``. FLT_TAIL advances after the write has been
accepted by the controller, and then the vector in FLT_CTRL, as it is at that
time, is raised if the interrupt enable is set. When the ring is full
(``FLT_TAIL + 1`` equals FLT_HEAD modulo the size) or disabled, the record is
dropped and FLT_STATUS overflow is set. Each function holds up to four
records inside the block while they wait for the write-order gate or for BME,
and a fifth is dropped with overflow set, so one function's faults never
stall another's. A record handed to the transmit path no longer counts
against the four. A fault is reported once per faulted request, when a read
reaches its queue head or when a write is picked. Records of a function in
reset are discarded. A WAIT status write and a fault record of one function
that are ready together may leave in either order. The record format is
given below, and other bits are zero.

=====  ========  ==========================================
DW     Bits      Field
=====  ========  ==========================================
0      3:0       Fault code (section 5.3)
0      4         Access was a write
0      13:8      Function
1      19:0      PASID
2, 3   47:0      Virtual address of the access (AxADDR)
=====  ========  ==========================================

7 DMA
=====

7.1 Acceptance and checks
-------------------------

An AR or AW is accepted when all of the following hold:

* its function has a free descriptor within DESC_QUOTA
* its function's backlog is below the backlog limit of 16,384 bytes
* none of its function's memory reads waiting to be sent and none of its
  writes in the write engine belongs to a request accepted two or more
  deadline ticks (section 11) earlier
* a read or write slot is free
* for AW, the write lines of the whole burst are reserved within WLINE_QUOTA
* its ID has no outstanding transaction of another function

Otherwise the request waits at the port. Each accepted request is answered
once. The requests below are answered SLVERR without any TLP, in their turn in
the function's queue.

* ``AxBURST`` FIXED or WRAP, or ``AxSIZE`` other than 7.
* A burst that crosses a 4 KB boundary.
* A function above ``NUM_VFS``, a function with BME clear, or a function in
  reset.
* A write whose ``WSTRB`` is not all ones on a beat other than the first and
  the last, whose first beat does not run from its first enabled byte to byte
  127 or starts below ``AWADDR[6:0]``, whose last beat does not start at byte
  0, whose single beat is not one contiguous nonzero run, or whose ``WLAST``
  does not match ``AWLEN``. Its data is taken and dropped.
* Once BME clears or the function enters reset in the middle of a write, the
  rest of the write is dropped and it is answered SLVERR, after the last of
  its memory writes that started (section 9).

The backlog of a function counts the bytes of its accepted DMA requests that
have not yet been sent. A read adds the 64-byte blocks it covers,
``64 * (2 * (ARLEN + 1) - ARADDR[6])`` bytes, and each memory read removes its
own blocks when it leaves or is dropped. A read answered SLVERR without any memory read
removes its blocks when it is answered. A write adds ``128 * (AWLEN + 1)``
bytes, and each 128-byte line is removed when its data has been sent or
dropped. A request that is in error when it is accepted (bad form, BME clear,
a function above ``NUM_VFS`` or in reset) is not counted. A function's backlog
is therefore below 20,480 bytes after any acceptance. A function whose memory
read or write has waited at the link for two ticks accepts nothing until that
TLP has been sent or dropped, so later requests of one kind cannot keep taking
the function's share of the link from an older request of the other. A request
that waits for its translation or for read buffer space does not hold the
function.

7.2 Reads
---------

A read burst lies in one 4 KB page and is translated once. It is split into
memory reads of at most ``min(MRRS, 512)`` bytes that never cross a naturally
aligned boundary of that size. The first read starts at the burst's address
and the last ends at its last byte. Memory reads carry the function's
requester ID, TC 0 and the no-snoop attribute from the leaf. A read is sent
only after its tag and its buffer space have been reserved, and the
completions are accepted at any time and in any order. The data beats of a
burst are returned on R without interleaving, in the order of section 12.1.
Each beat is OKAY or SLVERR by the state of the memory read that supplied it.

7.3 Writes
----------

W beats arrive in AW order. A write is split into memory writes of at most MPS
bytes that never cross an MPS-aligned boundary, with byte enables from the
first and last beat's strobes. The B response is sent as given in section 12.1.

7.4 Link sharing
----------------

The TLPs that functions originate (DMA reads and writes, table and ring
reads, fault records, WAIT status writes and MSI-X messages) share the link
through a deficit round robin across functions. MMIO completions are not part
of it. A function is charged the payload bytes of a DMA write, the requested
bytes of a DMA read and 64 bytes for any other TLP. While a function with a
non-negative deficit has a TLP ready, only such functions are served. When
none has, one other function is served and every deficit is raised by its
DRR_WEIGHT. A function with a non-negative deficit is raised to twice its
weight at most, and a function counts as having a TLP ready until 32 cycles
after its last one.

A function whose posted or non-posted TLPs wait for flow-control credits
while its deficit is non-negative may send one TLP of that class once the
credits return, even if its deficit has become negative meanwhile. Behind a
receiver that advertises room for a single maximum TLP, this keeps a large
write from waiting while the same function's reads spend its deficit.

The bound below holds for functions that have TLPs ready and BME set
throughout an interval and have weights of at least *M*, the larger of 512
bytes and the largest MPS of any function. A function whose TLPs wait for
flow-control credits still counts as having TLPs ready. If the deficits are
raised *n* times in the interval, the charged bytes ``B_f`` of the TLPs of
function *f* sent in it satisfy

    ``|B_f - n * w_f| <= 2 * w_f + 28 * M``

where ``w_f`` is the weight of *f*. The share of *f* in the bytes of these
functions is therefore at least ``(n * w_f - e_f) / (n * W + E)``. Here
``e_f = 2 * w_f + 28 * M``, ``W`` is the sum of their weights and ``E`` is
the sum of their ``e_f``. The share tends to ``w_f / W`` as the window grows.

No bound is given for a weight below *M*. Such a function can be served a
large TLP only once in several raises, so its requests can pass the
eight-tick deadline of section 11 and be answered SLVERR.

The backlog rules of section 7.1 bound how long an accepted request waits for
the link. A request of function *f* with weight ``w_f`` of at least *M*, whose
translation is in the TLB, is sent and, for a read, completed before its
deadline when the completion timeout satisfies

    ``T >= 8/5 * ((n_f * W + 2 * W + 28 * M * N) / R + 2 * H)``

    ``n_f = ceil((20,480 + 2 * w_f + 28 * M) / w_f) + 1``

The terms are listed below.

==========  ==========================================================================
Term        Meaning
==========  ==========================================================================
``w_f``     DRR_WEIGHT of *f*, in bytes
``W``       Sum of DRR_WEIGHT over the functions that have TLPs to send while the
            request waits, *f* included
``N``       Number of those functions
``M``       The larger of 512 bytes and the largest MPS of any function
``R``       Least rate, in charged bytes a cycle of ``clk``, at which the link
            carries the TLPs of these functions, which is the payload rate for
            memory writes of the largest MPS
``H``       Longest time from a memory read's transmission to the release of its
            buffer blocks, its completions and R beats, in cycles (0 for a function
            that only writes)
==========  ==========================================================================

The bound holds at any weights of at least *M*, with the quotas at their reset
values, also when every function keeps its backlog at the limit. For example,
three functions of weights 512, 1,024 and 2,048 with MPS 256 on a link that
carries 22.3 payload bytes a cycle, with H of 400 cycles, need ``T >= 23,138``
cycles for the function of weight 512 and ``T >= 10,024`` for the function of
weight 2,048. A request that misses the TLB adds the time of its table walk.
When the link or the host stops, requests still end at their deadlines as
given in section 11.

8 TLP forms
===========

8.1 Accepted
------------

The block accepts the TLP forms below. Every other type is handled as in
section 10.

=================  ==================================================================
Form               Use
=================  ==================================================================
MRd 3DW, 4DW       Host reads of BAR0 and BAR2
MWr 3DW, 4DW       Host writes of BAR0 and BAR2
CplD               Data for DMA reads, table walks and command-line reads
Cpl                UR, CA or CRS status for those reads
=================  ==================================================================

A 4DW header with an address below 4 GB is malformed. A completion may carry
up to 512 bytes and must end at the end of the request or at a 64-byte
aligned address. Requests of any TC are accepted, because the controller
maps every TC to VC0. The controller's ``rx_func`` is ignored for
completions.

The receive checks follow the base specification's rules for malformed TLPs.
A TLP is malformed when it has any of the following:

* an unknown format or type
* a length that does not match the payload or exceeds the function's MPS,
  which for a completion is the function named by its requester ID
* a memory request that crosses 4 KB
* illegal byte enables, a digest or address translation bits
* a processing hint outside a memory request
* address bits 1:0 set
* an IO or configuration request other than one DW with TC 0
* an illegal AtomicOp operand length
* for a completion, a TC other than 0, a reserved status, a CplD without
  successful status or a Cpl with it

8.2 Sent
--------

The block sends the TLP forms below. TC is 0 and TD, EP, TH and the RO and
IDO attributes are 0. A 3DW header is used for addresses below 4 GB.

=================  =============  ======================  ===========================================
Form               Length         Byte enables            Use
=================  =============  ======================  ===========================================
MRd 3DW, 4DW       1 to 128 DW    from the burst's bytes  DMA read, NS from the leaf
MRd 3DW, 4DW       16 DW          0xF, 0xF                Table walk read and command-line read
MWr 3DW, 4DW       1 DW to MPS    from the strobes        DMA write, NS from the leaf
MWr 3DW, 4DW       1 DW           0xF, 0x0                MSI-X message and WAIT status write
MWr 3DW, 4DW       4 DW           0xF, 0xF                Fault record
CplD               1 or 2 DW      \-                      MMIO read data
Cpl                0              \-                      UR or CA status
=================  =============  ======================  ===========================================

Tags are 10 bits. DMA reads use tags 0 to ``NUM_TAGS-1``, and table and ring
reads use the internal tags of section 11.3. A completion for a host read
carries the following:

* the completer ID of the target function, or the PF's for a function above
  ``NUM_VFS``
* the request's requester ID, tag, TC and attributes
* the byte count that the base specification gives for the request's length
  and byte enables
* the lower address bits 6:0 of the first enabled byte

A UR completion of a request other than a memory read carries a byte count of
4 and a lower address of 0.

9 Function reset, BME and link down
===================================

``flr_req[f]`` starts a function-level reset of *f*. New AXI requests of *f*
are answered SLVERR, its queued requests are answered SLVERR, and its tags
are retired and quarantined. Its walks, parked translations, command ring
work and queued fault records are dropped. Its cached translations,
contexts, upper-level entries and leaf lines, doorbells, pending interrupts,
error status and registers return to their reset values. Its MSI-X table
entries are cleared and every vector masked. Host requests to *f* during the
reset are handled as requests to an unmapped offset of *f* (section 10.2).
``flr_done[f]`` pulses when all of this is done, and requests of *f* are
served again from the cycle in which it pulses. No other function's state or
traffic is touched.

Every host request of *f* taken on the receive port before the cycle in which
``flr_done[f]`` pulses is served or dropped before that cycle. A request taken
before ``flr_req[f]`` and not yet served when it rises is dropped, or answered
as a request during the reset.

While one function resets, faults, sends host requests of any kind at any
rate or stops answering, every other function keeps at least 95% of the
throughput it has when that function is idle. A function's posted requests
hold the receive port only while the function holds four of them and the
oldest cannot leave. When that one is a window write without a B response
(section 3.5), the hold lasts at most 256 cycles each time the function's
posted requests have all left, which is at most 5% of any interval of 5,120
cycles or more that contains one such hold. Its non-posted requests wait only
behind its own earlier requests. Each time the function is marked held
(section 3.5), they hold ``rx_np_ready`` low for at most 256 + 2\ *n* cycles,
where *n* is the number of its non-posted requests stored, plus two cycles for
each MMIO completion of another function sent in that time, because the
target sends at most one completion every second cycle. A function that is
never marked has no request answered by the hold limit.

While ``cfg_bme[f]`` is clear no TLP of *f* is sent. DMA requests are
answered SLVERR, walks that need a table read fault with BME, and interrupts
stay pending. When ``link_up`` falls, every function goes through a
function-level reset and ``flr_done`` pulses for each.

If ``cfg_bme[f]`` is low in cycle *c*, no request TLP of *f* starts on the
transmit stream in cycle *c+2*. A TLP of *f* granted before the first such
cycle whose first beat has not been taken by the cycle after it is withdrawn.
It is never sent, also when ``cfg_bme[f]`` is set again before the TLP
reaches the transmit stream, and its credits are given back. No TLP of *f* is
granted while ``cfg_bme[f]`` is clear, nor until every TLP of *f* granted
before the fall has been sent or withdrawn. A TLP whose first beat was taken
is finished and counts as sent. MMIO completions are not requests and do not
depend on BME. What becomes of a withdrawn TLP of each source is listed
below.

=====================  ======  =========================================================================
Source                 TLP     Result of a TLP withdrawn at a BME fall
=====================  ======  =========================================================================
DMA read               MRd     The read's tags are retired and quarantined (section 11) and its buffer blocks freed. Every beat of the AXI read not yet returned is answered SLVERR. No completion timeout is logged.
DMA write              MWr     The AXI write is answered SLVERR, never OKAY, after the last of its memory writes that started. No memory write of it starts after its B. Its write lines are freed.
MSI-X message          MWr     The vector stays pending, with its PBA bit set, and the message is sent once BME is set.
Fault record           MWr     The record stays queued, FLT_TAIL does not advance and no interrupt is raised. The record is written once BME is set.
WAIT status write      MWr     The WAIT stays in execution, and its status write and interrupt follow once BME is set.
Table-walk read        MRd     The internal tag is retired and quarantined (section 11). The walk ends with the BME fault.
Command ring read      MRd     The internal tag is retired and quarantined (section 11). The ring stops with a read error (section 6.1).
=====================  ======  =========================================================================

A write of which every memory write started before it could be withdrawn is
answered OKAY.

A TLP is granted to a function only while ``link_up`` is high and the function
is not in reset. From the cycle after ``link_up`` falls, no TLP of the
function is granted until its ``flr_done`` has pulsed and ``link_up`` is high
again. A TLP that was granted before ``link_up`` fell, and whose first beat
had not been taken by the controller in a cycle with ``link_up`` high, is
dropped. It is never sent, also when ``link_up`` rises again before the TLP
reaches the transmit stream, and the credits reserved for it are not counted
against the limits of the new link. A TLP whose first beat was taken is
finished (section 3.2) and counts as sent. The function-level reset of the
link down ends only after every TLP of the function granted before it has been
sent or dropped. What happens to a dropped TLP of each source is listed below.

=====================  ======  =========================================================================
Source                 TLP     Result of a dropped TLP
=====================  ======  =========================================================================
DMA read               MRd     The read's tags are retired and quarantined (section 11) and its buffer blocks freed. Every beat of the AXI read not yet returned is answered SLVERR.
DMA write              MWr     The AXI write that lost a memory write is answered SLVERR, never OKAY. Its write lines are freed.
MSI-X message          MWr     The message is lost and not sent again. The vector's pending bit returns to its reset value with the function's reset.
Fault record           MWr     The record is lost and no interrupt is raised for it. The fault ring registers return to their reset values with the function's reset.
WAIT status write      MWr     The status write is lost and the WAIT interrupt is not raised. The command ring work is dropped by the reset.
Table-walk read        MRd     The internal tag is retired and quarantined (section 11). The walk is dropped by the function's reset.
Command ring read      MRd     The internal tag is retired and quarantined (section 11). The ring work is dropped by the function's reset.
MMIO completion        Cpl     A completion whose first beat was not taken while ``link_up`` was high is dropped, and so is every completion that is ready while ``link_up`` is low or in the cycle in which it rises.
=====================  ======  =========================================================================

A write of which every memory write was sent before ``link_up`` fell is
answered OKAY. The credits-consumed counters are zero while ``link_up`` is
low, and TLPs granted after it rises are judged against the limits presented
from that cycle on.

A reset on ``rst_n`` alone returns every register and every queue to its reset
value and answers nothing that was in flight. Completions for reads issued
before the reset can still arrive. Every tag is therefore quarantined after
every reset, the first one included, for seventeen quarantine ticks (section
11). No DMA, table or ring read is issued meanwhile, ``s_axi_arready``,
``s_axi_awready``, ``dma_rd_avail`` and ``dma_wr_avail`` stay low, and such a
completion is dropped as unexpected and logged. The block keeps no timeout
across ``rst_n``, so the reset quarantine is timed with the value that
software programs. The quarantine ticks run from reset with the reset value of
CPL_TIMEOUT, and a write of CPL_TIMEOUT during the reset quarantine sets Q
(section 11) to the written value at once, lower or higher, and restarts the
count. The reset quarantine therefore ends 17/8 of the last value written
after the reset, counted from that write, or 139,264 cycles after the reset
when CPL_TIMEOUT is not written. Software must program CPL_TIMEOUT after the
reset with a value at least as large as the one in use before it. No read is
issued during the reset quarantine, so the held lowering of Q in section 11
applies from its end on.

10 Errors
=========

10.1 Error codes
----------------

The codes on ``err_code`` and in ERR_STATUS are listed below. The controller
maps them to its advanced error reporting.

====  ===================  ===================================================
Code  Name                 Event
====  ===================  ===================================================
1     MALFORMED            Malformed TLP received
2     UR_REQUEST           Non-posted request answered UR, or posted request of an unsupported type
3     UNMAPPED_WR          Write to an unmapped offset, dropped
4     CA_SENT              Read answered CA, or an over-size write dropped
5     POISONED_REQ         Poisoned request received
6     CPL_UR               Completion with UR status
7     CPL_CA               Completion with CA status
8     CPL_POISONED         Poisoned completion
9     CPL_TIMEOUT          Completion timeout
10    CPL_UNEXPECT         Unexpected completion
11    CPL_BAD              Completion with a wrong byte count, lower address or length, an overlap, or a malformed payload
12    CPL_CRS              Completion with CRS status
13    WIN_WR_TIMEOUT       Window write or doorbell forward without B response by its timeout, or posted request dropped after or behind one
====  ===================  ===================================================

10.2 Actions
------------

The action for each error case is given below. An event is logged against the
function named in the last column.

==============================================  ======================================================  ==================================
Case                                            Action                                                  Function
==============================================  ======================================================  ==================================
Malformed request                               TLP dropped, MALFORMED                                  Controller's target function
Poisoned MWr to a BAR                           Dropped, POISONED_REQ                                   Target function
Poisoned MRd                                    Served normally, not logged                             \-
MRd to an unmapped offset or function           Cpl UR, UR_REQUEST                                      Target function, or 0
MWr to an unmapped offset or function           Dropped, UNMAPPED_WR                                    Target function, or 0
Over-size MRd                                   Cpl CA, CA_SENT                                         Target function
Over-size MWr                                   Dropped, CA_SENT                                        Target function
Window read answered SLVERR or DECERR           Cpl CA, CA_SENT                                         Target function
Window read without R response by its timeout   Cpl CA, CA_SENT, late response dropped unlogged         Target function
Window read with both IDs held or queue full    Cpl CA at once, CA_SENT                                 Target function
Window write answered SLVERR or DECERR          Not logged, the write is complete at the link           \-
Window writes without B response by timeout     Given up, WIN_WR_TIMEOUT, own-queue reads Cpl CA        Target function
Window write with given-up writes outstanding   Dropped, WIN_WR_TIMEOUT                                 Target function
Posted request held behind a window write       Dropped, WIN_WR_TIMEOUT with a zero header, merged      Target function
Doorbell forward with given-up writes           Dropped without logging                                 \-
Window read with given-up writes outstanding    Cpl CA at once, CA_SENT                                 Target function
Late B response of a given-up write             Dropped without logging                                 \-
IO, configuration, locked or atomic request     Cpl UR, UR_REQUEST                                      Target function
Vendor-defined type 1 message                   Dropped without logging                                 \-
Other message                                   Dropped, UR_REQUEST                                     Target function
Completion with UR, CA or CRS status            Its read retired with SLVERR, CPL_UR, CPL_CA, CPL_CRS   Tag's function
Poisoned completion                             Its read retired with SLVERR, CPL_POISONED              Tag's function
Bad completion                                  Its read retired with SLVERR, CPL_BAD                   Tag's function
Unexpected completion                           Dropped, nothing retired, CPL_UNEXPECT                  Function of the requester ID, or 0
Malformed or locked completion                  Dropped, MALFORMED or CPL_UNEXPECT                      Function of the requester ID, or 0
Completion timeout                              Read retired with SLVERR, CPL_TIMEOUT for each          Tag's function
                                                timed-out tag, whether or not its read was sent,
                                                with a memory read header holding only the
                                                requester ID and the tag
Translation fault                               SLVERR and a fault record, no PCIe error                \-
Command ring error                              Ring stopped, CMD_STATUS                                \-
AXI request error                               SLVERR, no TLP, no PCIe error                           \-
==============================================  ======================================================  ==================================

A tag is outstanding from its issue until its terminating completion arrives
or it is retired. A completion is unexpected when its tag is not outstanding,
is quarantined, or its requester ID is not the RID of the tag's function. A
duplicate of a read's last completion is therefore unexpected and leaves the
read OKAY. A completion is bad in any of the following cases:

* its byte count does not match the bytes still outstanding for it
* its lower address is not the request address plus its offset modulo 128
* its length does not match its byte count and position
* it covers a block already received
* it ends other than at the end of the request or a 64-byte aligned address

A bad or errored completion retires only its own read, and data of a retired
read is never written to another read's buffer. A read of a table walk or
command line that ends in error faults the walk (READ_ERR) or stops the ring
(read error).

The receive parser reports up to two events a cycle, one for each segment in
which a TLP ends, and every event reaches the error logger. In the cycle it
arrives an event sets its ERR_STATUS bit and, while ERR_FIRST is not valid, is
captured in ERR_FIRST and the header registers. It is then queued to
``err_*``. The receive parser's events share one queue of eight entries and
reach the port in the order of their TLPs, segment 0 first in a beat. Each
other source has a queue of four entries, so events of different sources may
reach the port in any order. An event that finds its queue full is not queued
and sets ERR_LOST of its function instead. Every error is therefore either
sent on ``err_*`` or counted in ERR_LOST, and logging never holds receive,
completions or host requests. Events of one cycle are captured in the order
receive segment 0, receive segment 1, MMIO target, completion lanes 0 and 1,
completion timeouts, and an event never replaces a valid capture. A W1C write
of ERR_STATUS in the same cycle as an event takes effect first. An event of
a host request can reach ERR_STATUS after later requests of the function have
been answered. Events of a function in reset reach the port but leave its
status untouched.

11 Deadlines, timeout and quarantine
====================================

A free-running deadline tick divides the completion timeout T (CPL_TIMEOUT) by
eight. Every accepted AXI request is stamped with the tick count at
acceptance, and every tag with its issue tick. A DMA read tag times out eight
ticks after its request's acceptance, so its request gets SLVERR between 7T/8
and T after acceptance. A request still queued at the head of its function
when it is eight ticks old is answered SLVERR then. A write that is still
sending its memory writes at that age, for example one held at the link by
credits, is cut off the same way. The memory writes it has already started are
sent whole, the rest are dropped, and its SLVERR follows the acceptance of the
last one started, so part of such a write can reach memory. Every accepted
read gets its last R beat within T plus the drain bound D of section 11.1, and
every accepted write its B response within T plus 1,000 cycles. A table or
ring read times out eight ticks after its issue.

Quarantine is timed by a second tick, which divides the quarantine timeout Q
by eight. Q follows CPL_TIMEOUT, but it is never lowered while a tag issued
under a larger value can still be quarantined. A write of CPL_TIMEOUT sets Q
to the larger of Q and the new value at once, and Q takes the value of
CPL_TIMEOUT seventeen quarantine ticks after the last write, except during the
reset quarantine (section 9). Both dividers restart on every write of
CPL_TIMEOUT, and the quarantine divider also restarts when Q is lowered, so
the two ticks can differ in phase once a lower value has been written. Every
tag is stamped with the quarantine tick count at its issue.

A tag retired before its terminating completion has arrived (timeout, a bad
completion, FLR, link down or ``rst_n``) is quarantined until seventeen
quarantine ticks after its issue. Q stays at or above the T in force at the
issue for that whole time, so the quarantine lasts at least 2T of that value
whatever is written later (section 9 gives the case of ``rst_n``). The
terminating completion is the one that completes the request's byte count or
carries UR or CA status. A tag retired after its terminating completion,
including one retired by a bad completion that was terminating, is not
quarantined. A completion for a quarantined tag is unexpected. The link
partner must never return a completion more than 2T after the request was
issued, where T is the value in force at the issue.

A write that lowers CPL_TIMEOUT while reads are outstanding, with or without
a reset, shortens their deadlines as the deadline tick speeds up from the
write. Their quarantine still counts in ticks of the old value. For example, a
function-level reset retires a read issued with T = 0x10000, and T = 0x400
is written afterwards. The tag stays quarantined until at least 131,072
cycles after its issue, and a completion for it that arrives before then is
dropped as unexpected and logged.

11.1 Drain bound
----------------

The drain bound D is the longest time from a read's deadline (section 11) to
its last R beat, provided the engine accepts R in every cycle. P is the
internal tag pool (section 11.3), B = ``RDBUF_BYTES``/64 is the number of
buffer blocks and S = 256 is the number of read slots. D is the sum of the
terms below, ``NUM_TAGS`` + P + B + 3S + 32.

==========  ==================================  ==========================================================
Term        Cycles                              Cause
==========  ==================================  ==========================================================
Retirement  ``NUM_TAGS`` + P                    The retire lane ends one tag a cycle, and every tag that
                                                expired by the deadline is ahead of the read at most once
Drain       B + 3S                              Two drain rounds of at most the whole buffer, two blocks
                                                a beat, plus up to 1.5 cycles per read for a partial beat
                                                and the fetch of its first chunk
Pipeline    32                                  Retire lane, completion checks, order lists, chunk fetch
                                                and R queue
==========  ==================================  ==========================================================

The drain serves ready reads in rounds. A round holds every read whose chunks
had all completed or been retired when the round began, and sends each of
them as it reaches the head of its ID. The next round begins when none of
them can go. A read that is ready therefore waits only for the rest of the
round under way and for the reads of its own round, and every read ahead of
it on its ID is ready by then because it was accepted earlier.

The resulting bounds are given below.

=========================================  =========  ==============
Build                                      P          D (cycles)
=========================================  =========  ==============
Default, 63 VFs, 32 or 128 TLB entries     128        3,488
0 VFs                                      64         3,424
128 tags, 32 KB buffer                     128        1,568
=========================================  =========  ==============

A burst answered SLVERR whole at its function's queue head without any tag
(section 7.1) holds no block, but it takes one cycle per beat. Each such
burst sent ahead of the read therefore adds at most 33 cycles to D.

11.2 Function reset
-------------------

Internal tags quarantined by a reset on ``flr_req`` while the link is up stay
counted against the function's own cap until their quarantine ends (section
11.3). They all leave quarantine within seventeen quarantine ticks of
``flr_done``, well inside the 100 ms that software waits after a
function-level reset, and the function's table reads are issued again from
then on.

11.3 Internal tags
------------------

Table walks and command-ring reads use internal tags from a pool of P tags
numbered from ``NUM_TAGS``. P is the larger of 64 and twice the number of
functions, rounded up to a power of two, so it is 64 with 0 VFs and 128 in
every other shipped build. A function holds at most eight internal tags,
quarantined ones included, and a prefetch read is issued only while the
function holds fewer than seven, so its prefetches leave at least one of its
tags to demand walks and command-ring reads. A tag retired by a function reset
or by the drop of its read (section 9) while ``link_up`` is low, or during the
reset that a link down starts, counts against no function's cap from its
retire on, because no function controls the link. Until its quarantine ends it
is still held by its function for the reservation. One free tag is kept for
every function that holds none, so no set of functions can hold the whole
pool. A function that cannot get a tag, because it is at its cap or held back
by this reservation, delays neither the walks nor the command-ring reads of
another function. Its walks give up their walk slots to other functions until
it can get a tag.

The eight ticks of a table or ring read count from the allocation of its tag,
whether or not the read has been sent. A read still waiting for non-posted
credits at its deadline is never sent. Its walk faults with READ_ERR, or its
ring stops with a read error, and CPL_TIMEOUT is logged against its function.
A DMA request that waits for a walk keeps its own deadline (section 11). That
deadline can pass before the deadline of the walk's table read, by one tick
when a tick begins between the acceptance and the allocation of the read's
tag. The request is then answered SLVERR, the walk goes on, and its read can
still be sent until the read's own deadline.

A walk made stale by an invalidation keeps its tag until the tag's
terminating completion arrives. The line is then discarded and the tag is
freed without quarantine. If the stale read times out or its completion is
bad instead, the tag is quarantined as in section 11.

12 Ordering
===========

12.1 Rules
----------

The block keeps these orders.

* R data returns in acceptance order per ID. Bursts of different IDs may be
  returned in any order.
* A B response is sent after the last memory write of its burst has been
  accepted by the controller, in acceptance order per ID.
* Memory writes of one function leave in the function's acceptance order.
  Writes of different functions may be reordered.
* An MSI-X message or fault record of a function is sent only after every DMA
  write of that function accepted before the interrupt request or the fault
  has been sent or answered SLVERR.
* WAIT status writes, fault records and their interrupts are ordered as
  given in sections 6.1 and 6.3. CMD_HEAD advances past a command after it
  has completed.
* Posted host requests of one function are served in arrival order, and
  register writes reach their units in that order. A unit may apply a write
  up to four cycles after it takes it, so writes of one function to
  different units (Eboli-HIF Microarchitecture, section 1.1) may take effect
  up to four cycles out of arrival order. A register read returns the state
  after every earlier register write of its function to the same unit. A
  posted request that arrives after a register read may pass it, and the
  read may then return the state after that write.
  Non-posted host requests of one function are taken in arrival order and
  never pass an earlier posted request of their function. Requests of
  different functions may be served in any order. A window read's
  completion is sent when its data returns, so later non-posted requests
  may complete before it.
* Window reads wait for the earlier window writes and doorbell forwards of
  their function as given in section 3.5. A posted request that arrives after
  a window read may pass it, and the read may then return either value.

12.2 Requests that meet
-----------------------

Where requests meet on one address or resource the outcome is given below.

=====================================================  ============================================================================================================
Case                                                   Outcome
=====================================================  ============================================================================================================
DMA read and write to the same host address            Order free (AXI read and write channels are independent)
DMA writes to one address, one function, one ID        Acceptance order
DMA writes to one address, other IDs or functions      Order free
Two writes of one doorbell before forwarding           One forwarded write with the last value
Doorbell write while it is being forwarded             Forwarded again afterwards with the new value
Invalidation while a walk of the page is in flight     The walk restarts on a new tag and installs only what it reads after the invalidation
Invalidation of one function, WAIT of another          Independent, neither waits for the other
PASID_BASE or table write while walks are in flight    In-flight walks of that function may use either value, so software follows the change with INV_FUNC and WAIT
MSI-X table write while its vector is pending          The message uses the table contents when it is sent
Two interrupt requests of one pending vector           One message, after the writes accepted before the later request
CPL_TIMEOUT write with requests outstanding            Stamps are kept, the new tick period applies from the write
Late completion of a quarantined tag                   Dropped as unexpected, logged, nothing retired
Late R response of a timed-out window read             Dropped without an event, its ID is free again
Late B response of a given-up window write             Dropped without an event, writes served again after the last
Window write after a read of its function              The read may return the old or the new value
Completion for a tag retired in the same cycle         The retirement wins and the completion is unexpected
FLR of one function while another is active            The other function keeps its fairness bound
=====================================================  ============================================================================================================
