Interface specification
=======================

Rottnest-NVMe serves the NVMe queue interface of one controller over PCIe: an
admin queue pair and 32 I/O submission and completion queues of 2 to 1,024
entries. It fetches commands from host memory, hands Read, Write and Flush to the
flash translation layer (FTL), hands every other command to firmware, moves data by
PRP, writes completions and sends MSI-X messages. This page specifies what you see
at its ports and registers. It follows the NVM Express Base Specification over
PCIe where it says nothing else.

Everything runs on ``clk`` (333 MHz). ``rst`` is synchronous and active high.

Configuration
-------------

=========================  ===================================================
item                       value
=========================  ===================================================
queues                     queue 0 is the admin pair, queues 1 to 32 are I/O
queue size                 2 to 1,024 entries (zero-based size 1 to 1,023)
queue base                 4 KiB aligned, physically contiguous (CAP.CQR = 1)
SQ entry, CQ entry         64 bytes, 16 bytes
commands in flight         128 (tags 0 to 127)
memory page size           4 KiB only (CC.MPS must be 0)
maximum transfer           128 KiB (MDTS = 5)
data pointers              PRP only: PRP1, PRP2 and PRP lists
MSI-X vectors              33, table and PBA in BAR0
=========================  ===================================================

Ports
-----

All handshakes follow AXI rules: a transfer happens in a cycle where valid and
ready are both high, and a valid, once raised, stays high with its payload
unchanged until the transfer. Every valid and ready output of the block is low
while ``rst`` is high.

==========================  ====  ==========================================================
port group                  dir   use
==========================  ====  ==========================================================
``clk``, ``rst``            in    clock and synchronous reset
``s_bar0_*``                      AXI4-Lite slave, 14-bit address, 32-bit data: host MMIO
``s_fw_*``                        AXI4-Lite slave, 12-bit address, 32-bit data: firmware
``fw_irq``                  out   level, firmware attention
``m_axi_*``                       AXI4 master, 64-bit address, 256-bit data, 2-bit ID
``m_media_cmd_*``           out   media command (valid/ready)
``m_axis_h2m_*``            out   AXI4-Stream, Write data to the media buffer
``h2m_credit``              in    pulse, the FTL grants room for one Write chunk
``s_axis_m2h_*``            in    AXI4-Stream, Read data from the media buffer
``s_media_done_*``          in    media done (valid/ready)
``media_abort_req``         out   level, asks the FTL to drop every tag
``media_abort_ack``         in    level, the FTL has dropped every tag
``msix_enable``             in    MSI-X Enable from the MSI-X capability
``msix_function_mask``      in    Function Mask from the MSI-X capability
``bus_master_enable``       in    Bus Master Enable from the Command register
==========================  ====  ==========================================================

Register slaves
~~~~~~~~~~~~~~~

Both register slaves take one read and one write at a time. A write needs its
address and data (AW and W may come in either order); only full 32-bit writes
(``wstrb`` = 0xF) change a register, except in the MSI-X table, which honours the
strobes. Every access gets OKAY. A read of an unmapped or write-only address
returns 0, and a write to an unmapped or read-only address is ignored. Bits that
the tables name no field for read 0 and ignore writes (CC bits 3:1 and 31:24, for
example). 64-bit registers are accessed as two dwords, low first.

Host memory master
~~~~~~~~~~~~~~~~~~

``m_axi_*`` carries ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
``awvalid``/``awready``; ``wdata``, ``wstrb``, ``wlast``, ``wvalid``/``wready``;
``bid``, ``bresp``, ``bvalid``/``bready``; ``arid``, ``araddr``, ``arlen``,
``arsize``, ``arburst``, ``arvalid``/``arready``; ``rid``, ``rdata``, ``rresp``,
``rlast``, ``rvalid``/``rready``. Every burst is INCR with ``awsize``/``arsize`` 5
(32 bytes) and never crosses a 4 KiB boundary.

=====  =========================  =====================================
ID     direction                  traffic
=====  =========================  =====================================
0      read                       SQ entries, up to four (8 beats) a read
1      read                       PRP list entries, up to 8 beats a read
2      read                       Write data, at most 16 reads outstanding
0      write                      Read data, CQ entries, MSI-X messages
=====  =========================  =====================================

Responses on one read ID must return in order; different IDs may interleave. B
responses return in order. A CQ entry is one beat at its 16-byte slot address
with the entry in byte lanes 16 x ``awaddr[4]`` and a 16-byte strobe. An MSI-X
message is one beat at the message address with the data dword in lanes
4 x ``awaddr[4:2]`` and a 4-byte strobe. At most 16 writes are unacknowledged.

From the cycle after ``bus_master_enable`` falls until it rises again, no new AR
or AW is issued. Transactions already issued complete.

The block cannot tell a stale response from a new one, so the AXI bridge and the
FTL must be reset by the same reset as the block.

Media command
~~~~~~~~~~~~~

One transfer per Read (0x02), Write (0x01) or Flush (0x00) on an I/O queue that
passed every check. NVMe sets no order between commands, so media commands reach
the FTL in no set order. A command that waits for something only some commands
need (a PRP list read, a list slot, room on ``m_axis_h2m``) does not hold back a
command that does not need it: a command with no PRP list passes one whose list is
being read, a list of up to three entries passes one that waits for a list slot,
and Reads pass Writes whose data waits on ``m_axis_h2m``. Writes hold at most
four of the eight list slots, so a Read with a long list never waits for a slot
that a Write waiting for ``m_axis_h2m`` holds. While ``m_media_cmd_ready`` is low,
fetch and the firmware mailbox go on.

=========================  =====  ============================================
signal                     width  meaning
=========================  =====  ============================================
``m_media_cmd_tag``        7      tag, names the command on every other port
``m_media_cmd_opcode``     8      0x00, 0x01 or 0x02
``m_media_cmd_nsid``       32     namespace
``m_media_cmd_slba``       64     CDW10 and CDW11
``m_media_cmd_cdw12``..15  32     CDW12 to CDW15 as the host wrote them
``m_media_cmd_len``        18     byte length, (NLB + 1) << LBADS, 0 for Flush
=========================  =====  ============================================

Data streams
~~~~~~~~~~~~

Command data is cut into chunks on the namespace's 4 KiB units. The command's
first unit is u0 = SLBA >> (12 - LBADS), and chunk k is the part of its data
inside unit u0 + k. The first chunk starts at byte offset
(SLBA mod 2^(12 - LBADS)) << LBADS of its unit, and the last chunk ends where the
data ends, so both can be shorter than 4 KiB. Every chunk is a multiple of 512
bytes, and a command of up to 128 KiB has up to 33 chunks (indexes 0 to 32). With
LBADS = 12 every chunk is 4 KiB and chunk k starts at command byte 4,096 x k.

One chunk is one packet. Byte 0 of the packet is the chunk's first data byte, and
byte k is in lane k mod 32 of beat k / 32. ``tid`` is the tag, ``tuser[5:0]`` the
chunk index, and ``tlast`` marks the chunk's last beat. Packets of different tags
may interleave only at packet boundaries, and one tag's chunks may come in any
order. A packet, once started, is always finished.

=========================  =====  ================================================
signal                     width  meaning
=========================  =====  ================================================
``m_axis_h2m_tdata``       256    Write data
``m_axis_h2m_tid``         7      tag
``m_axis_h2m_tuser``       7      chunk index 5:0, flag 6 (valid with ``tlast``)
``h2m_credit``             1      one cycle high grants one credit
``s_axis_m2h_tdata``       256    Read data
``s_axis_m2h_tid``         7      tag
``s_axis_m2h_tuser``       6      chunk index
=========================  =====  ================================================

Write data moves on credits. The FTL raises ``h2m_credit`` for one cycle each
time it has reserved room for one more whole chunk, of whatever tag and length.
The block starts the host reads of a chunk only with a credit in hand. A chunk
is started, and uses its credit, when its first host read is accepted on
``m_axi``, and a started chunk always ends as one packet. The FTL may have at
most 32 credits outstanding (granted, and not yet used by a packet whose first
beat it has accepted). Credits describe the FTL's buffer room, so only ``rst``
clears them, on both sides, to 0. A controller reset and a media abort leave them
as they are, and a credit granted during either counts. The FTL grants credits as
its room allows, never waiting for a done to be accepted or for ``s_axis_m2h``,
because a held Write done closes the done port until that Write's last chunk has
been sent. The remaining chunks of a Write that the FTL has failed are credited,
accepted and discarded like any other.

On ``m_axis_h2m`` the block sends each Write's chunks in order, after the FTL
accepted the Write's media command. Writes are sent in no set order, except that
once the block holds a Write's done, H2M starts that Write after the Write whose
chunks it is starting and at most three more that it had already chosen. The host
read channel is shared with SQ fetches and list reads, and the block keeps up to
16 data reads outstanding. Every packet was credited, so the FTL must take each
beat offered on
``m_axis_h2m`` with ``tready`` low for at most 16 cycles at a time, inside a packet
and between packets alike. Packets leave in the order their chunks started.
``tuser[6]`` is valid on the ``tlast`` beat and flags a chunk that must not be
stored: a host read of it returned an error, or it was finished with filler during
a controller reset. The FTL discards a flagged chunk and keeps the old data for
those blocks. A chunk finished with filler has its full beat count. Each byte of
it whose host read was issued on ``m_axi`` carries the host data, and every other
byte is zero.

On ``s_axis_m2h`` the FTL sends each Read chunk once. Once it has sent a packet's
first beat, it sends the rest with ``tvalid`` low for at most 16 cycles at a time,
because the packet's host writes hold the single write ID, and CQ entries and
MSI-X messages wait behind them. A packet is dropped whole,
with no host write, and logs FTL_PROTOCOL with its tag, when its first beat names
a tag that is not at the FTL (see below) or is not a Read, or names a chunk
outside its command.

Media done
~~~~~~~~~~

``s_media_done_tag`` and ``s_media_done_status`` (15 bits, the NVMe status field
{DNR, M, CRD, SCT, SC}) end a media command. The FTL gives done for a Read only
after the last beat of every chunk of the Read was accepted. It may give done for a Write
at any time after the command was accepted, including early with an error; the
block holds ``s_media_done_ready`` low for that tag until the Write's last chunk
has left ``m_axis_h2m``. The FTL must go on accepting ``m_axis_h2m`` while a done is
held, and must accept and discard the rest of a Write it has failed.

Media abort
~~~~~~~~~~~

The block raises ``media_abort_req`` in the first cycle of a controller reset,
before it accepts another done. The FTL finishes any
packet in progress on ``s_axis_m2h``, drops every tag and raises
``media_abort_ack``. It takes ``m_axis_h2m`` under the 16-cycle rule at all times,
before, during and after the abort, because every started chunk still arrives as
a packet.
The block then lowers the request, and the FTL lowers the acknowledge. Dones that
arrive during the abort are accepted and discarded. Credits are not part of the
abort. The FTL discards each packet of a dropped tag, whether it carries filler or
host data, and frees its room. Every chunk of a dropped tag, including one whose
first host read is accepted after the request rose, leaves on ``m_axis_h2m``
before the block offers a media command on that tag again and before it raises
the request again.

A media command that was already offered when the request rose stays offered until
the FTL takes it, because a valid is never withdrawn; the FTL drops it with the
other tags.

Tags at the FTL
~~~~~~~~~~~~~~~

A tag is at the FTL from the cycle after its media command transfer until its
done is accepted. A packet is checked in the cycle its first beat is accepted; when
a done of the same tag is accepted in that cycle, the packet counts as arriving
after the done and is dropped as one naming a tag not at the FTL. A done that
names a tag not at the FTL is accepted and dropped, and logs FTL_PROTOCOL with the
tag. A dropped done or packet that names a tag not at the FTL changes no command's
completion. A packet dropped for a tag at the FTL (a Write, or a chunk outside the
command) and a packet that ends early or late give that command Data Transfer
Error. While the controller is not ready (from reset or a controller reset until
CSTS.RDY is 1 again) and during a controller reset, dones and packets are accepted
and discarded without FTL_PROTOCOL. The block holds ``s_media_done_ready`` low for
a tag while a packet of that tag is in progress on ``s_axis_m2h``, so that no
beat of a command is written after its completion. A packet that is dropped
leaves host memory unchanged.

Host registers (BAR0)
---------------------

=============  =======  ====  ==================================================
offset         name     acc   fields
=============  =======  ====  ==================================================
0x0000         CAP      RO    64-bit, values below
0x0008         VS       RO    0x0001_0400 (1.4.0)
0x000C         INTMS    RO    0 (MSI-X only)
0x0010         INTMC    RO    0
0x0014         CC       RW    EN 0, CSS 6:4, MPS 10:7, AMS 13:11, SHN 15:14,
                              IOSQES 19:16, IOCQES 23:20
0x001C         CSTS     RO    RDY 0, CFS 1, SHST 3:2
0x0024         AQA      RW    ASQS 11:0, ACQS 27:16 (zero-based)
0x0028         ASQ      RW    64-bit, bits 11:0 read 0
0x0030         ACQ      RW    64-bit, bits 11:0 read 0
0x1000 + 8y    SQyTDBL  WO    SQ y tail, bits 15:0
0x1004 + 8y    CQyHDBL  WO    CQ y head, bits 15:0
0x2000 + 16v   MSI-X    RW    table entry of vector v (0 to 32)
0x3000         PBA      RO    pending bits of vectors 0 to 31
0x3004         PBA      RO    bit 0 pending bit of vector 32
=============  =======  ====  ==================================================

CAP fields: MQES 15:0 = 1023, CQR 16 = 1, AMS 18:17 = 0, TO 31:24 = 20 (10 s),
DSTRD 35:32 = 0, NSSRS 36 = 0, CSS 44:37 = 0x01 (NVM command set), BPS 45 = 0,
MPSMIN 51:48 = 0, MPSMAX 55:52 = 0, every other bit 0. CC, AQA, ASQ and ACQ reset
to 0. Doorbells read 0.

Doorbells
~~~~~~~~~

A doorbell write is queued (four deep) and answered once queued, so BRESP can
come before the doorbell takes effect; doorbells take effect in the order
written. While CSTS.RDY is 0 doorbell writes are answered and ignored. A doorbell
is invalid, changes nothing and is logged for firmware (event 1) when:

==========  ===================================================================
reason      condition
==========  ===================================================================
0           the queue does not exist, or is an SQ being deleted
1           the value is not below the queue size
2           an SQ tail would pass the head (more entries added than free slots)
3           a CQ head would release a slot that was never posted
==========  ===================================================================

MSI-X table
~~~~~~~~~~~

Each vector's entry is four dwords: message address low (bits 1:0 read back as
written and are not used), message address high, message data, vector control
(bit 0 mask). Mask bits reset to 1. Entries are kept across a controller reset.
An entry's address and data read back undefined until written. Table dwords past
vector 32 read 0.

Controller states
-----------------

=====================  =======================================================
event                  behaviour
=====================  =======================================================
CC.EN 0 to 1           The block checks CC: MPS 0, AMS 0, IOSQES 6, IOCQES 4,
                       CSS 0, and AQA sizes 1 to 1023. On a failure it sets
                       CSTS.CFS and logs event 6. Otherwise it creates admin
                       SQ 0 and CQ 0 (vector 0, interrupts enabled) from AQA,
                       ASQ and ACQ, logs event 3 and waits for firmware's
                       ENABLE_ACK, then sets CSTS.RDY.
CC.SHN written 01/10   I/O SQs are no longer fetched (admin goes on). An I/O
                       SQ claim already sent to the context store still ends
                       in its read, and CSTS.SHST becomes 01 once that read
                       has started, so no I/O SQ read starts once SHST reads
                       01. Until then SHST reads 00, while the claim passes
                       the context store and the AXI read address channel
                       (typically under 20 cycles, longer while the channel
                       is held or bus mastering is off). Event 4 is logged
                       once every I/O SQ read has returned its entries, so
                       BUSY_TAGS counts every I/O command fetched before the
                       event. A controller reset that starts before event 4
                       drops the event. Firmware completes or aborts every
                       outstanding command, flushes the media and writes
                       SHUTDOWN_DONE; then SHST = 10.
CC.EN 1 to 0           Fetch, dispatch and new host reads and writes stop at
                       the end of the cycle in which ``media_abort_req``
                       rises, so an AR, an AW or a media command can still be
                       raised in that cycle. Bursts already started finish.
                       The block raises ``media_abort_req`` and logs event 5.
                       When the FTL has acknowledged, firmware has written
                       RESET_ACK, every host read and write has its response
                       and every started Write chunk has left on
                       ``m_axis_h2m``, the block clears every queue, tag,
                       fence and pending interrupt and then clears CSTS.RDY,
                       CSTS.SHST and CSTS.CFS. No host write is issued once
                       RDY is 0. CC, AQA, ASQ, ACQ, the MSI-X table and
                       firmware configuration keep their values. CC.EN written
                       1 during the reset takes effect when the reset ends. A
                       host can do so when CC.EN was cleared before CSTS.RDY
                       became 1, because RDY then already reads 0.
fatal error            CSTS.CFS = 1, fetch stops, event 6. From the second
                       cycle after a fetch read beat with an error response,
                       no command is released from fetch order, because the
                       failed read left entries that no consume covers.
                       Commands released before then may still reach the FTL
                       or the mailbox. Completions of commands already
                       dispatched may or may not be written. The host
                       recovers with CC.EN 1 to 0.
``rst``                Every register returns to its reset value; MSI-X mask bits
                       are 1; nothing is in flight; no H2M credit is held. The
                       AXI bridge, the FTL and firmware are reset with the
                       block.
=====================  =======================================================

The fatal errors are: an error response to an SQ fetch read, to a CQ entry
write or to an MSI-X write, and a failed CC check at enable.

Command processing
------------------

The block fetches SQs round robin, keeping one SQ for up to 2^AB commands (AB
from firmware, 7 means no limit), and reads up to four entries at a time. While
media commands wait to be dispatched, an I/O fetch never takes any of the last
four free tags, so that commands on the admin SQ find a tag. The block sees a
wait two cycles after it starts, and a fetch that begins in those two cycles
can still take them. An SQ
is skipped while its CQ has no free slot that is not already promised to a
fetched command, so a full CQ holds no tags and stalls only its own SQs. SQHD in
an entry covers at least the command it completes.

Read (0x02), Write (0x01) and Flush (0x00) on an I/O queue go to the FTL after
these checks, in this order. A failing command completes with the status below
(DNR set except for Data Transfer Error) and never reaches the FTL.

=================================================  ===========================  ======
check                                              status                       code
=================================================  ===========================  ======
FUSE != 0 or PSDT != 0                             Invalid Field in Command     0x02
NSID not in 1..NN (Flush also takes 0xFFFFFFFF)    Invalid Namespace or Format  0x0B
Read or Write longer than 128 KiB                  Invalid Field in Command     0x02
PRP1 bits 1:0 not 0                                PRP Offset Invalid           0x13
two pages and PRP2 bits 11:0 not 0                 PRP Offset Invalid           0x13
list (over two pages) and PRP2 bits 2:0 not 0      PRP Offset Invalid           0x13
a PRP list entry used with bits 11:0 not 0         PRP Offset Invalid           0x13
error response to a PRP list read                  Data Transfer Error          0x04
=================================================  ===========================  ======

The length is (NLB + 1) << LBADS. The last entry of a PRP list page is a pointer
to the next list page only when more than one list entry remains to be read; a
pointer with bits 11:0 not 0 also fails with PRP Offset Invalid. When several list
entries fail, the first in list order sets the status, and an error response fails
every entry of its beat.

Every other command, and every admin command, goes to the firmware mailbox.
Firmware executes it, moving any data by its own means, and posts its completion.

Completion status is the FTL's or firmware's, except that a media command whose
data transfer had an error (an error response to a data read or write, or an FTL
stream protocol error) completes with Data Transfer Error (0x04).

Completion entry
~~~~~~~~~~~~~~~~

======  ====================================================================
dword   contents
======  ====================================================================
0       DW0 from firmware, 0 for media commands and rejections
1       0
2       SQID 31:16, SQHD 15:0
3       status 31:17, phase tag 16, CID 15:0
======  ====================================================================

The phase tag is 1 on the first pass through a new CQ and inverts at each wrap.
The host never clears entries, and the block never reads them.

In the entries of one SQ, taken in the order they are written, SQHD never goes
back while the SQ exists.

SQHD frees SQ slots, not commands. A slot that SQHD has passed can be refilled
while the command that was fetched from it is still executing, so a CID stays in
use until its own completion has been consumed, and host software must not derive
CIDs from slot indexes. The ring protocol model found this with a host that did.

Interrupts
~~~~~~~~~~

Each completion posted to a CQ with interrupts enabled counts against its vector.
The vector fires when the count reaches THR + 1, or when TIME ticks of the
firmware's prescaler have passed since its first uncounted completion (TIME 0
fires at once). Vector 0 and vectors whose coalescing-disable bit is set fire at
once. A fired vector's PBA bit is set; its message is sent while the vector is
unmasked, the function mask is 0 and MSI-X is enabled, and the bit then clears. A
message is sent only after the entries it reports were written, and one message
may cover many entries.

Masking does not recall a message that the block has already chosen to send, and
such a message can wait behind other writes for any number of cycles. After the
response of a write that sets a vector's mask bit, at most one message AW for that
vector is raised. From the cycle in which ``msix_function_mask`` rises or
``msix_enable`` falls, at most one message AW is raised.

Firmware registers
------------------

=======  ==============  ====  =========================================================
offset   name            acc   fields
=======  ==============  ====  =========================================================
0x000    FW_CTRL         WO    write 1: ENABLE_ACK 0, SHUTDOWN_DONE 1, RESET_ACK 2
0x004    FW_STATUS       RO    CC.EN 0, RDY 1, CFS 2, SHST 4:3, state 10:8
0x008    FW_IRQ_STATUS   RO    mailbox not empty 0, event log not empty 1
0x00C    FW_IRQ_ENABLE   RW    same bits; ``fw_irq`` = OR of status AND enable
0x010    NS_CFG          RW    LBADS 3:0 (9 to 12, reset 9)
0x014    NN              RW    number of namespaces 31:0 (reset 1)
0x018    ARB_CFG         RW    AB 2:0 (reset 0)
0x01C    COAL_CFG        RW    THR 7:0, TIME 15:8 (reset 0)
0x020    TICK_DIV        RW    prescaler 15:0, a tick every value + 1 cycles (reset 33,299)
0x024    COAL_DIS0       RW    coalescing disable, vectors 0 to 31 (reset 0)
0x028    COAL_DIS1       RW    bit 0 coalescing disable, vector 32 (reset 0)
0x02C    BUSY_TAGS       RO    number of tags in use
0x040    MBX_HEAD        RO    valid 31, SQID 21:16, tag 6:0
0x044    MBX_POP         WO    write: take the command at MBX_HEAD
0x048    CMD_SEL         RW    tag 6:0 whose command shows at CMD_DW
0x080    CMD_DW0..15     RO    the 16 dwords of the selected command
0x100    POST_TAG        RW    tag 6:0, deferred 8
0x104    POST_STATUS     RW    status 14:0
0x108    POST_DW0        RW    DW0
0x10C    POST_GO         WO    write: post the completion
0x110    POST_RESULT     RO    busy 0, CQ full 1 (deferred post refused)
0x140    QOP_BASE_LO     RW    ring base 31:12, bits 11:0 read 0
0x144    QOP_BASE_HI     RW    ring base 63:32
0x148    QOP_ARG         RW    size (zero-based) 15:0, CQID or vector 21:16, IEN 24
0x14C    QOP_CMD         WO    opcode 2:0 (1 create SQ, 2 create CQ, 3 delete SQ,
                               4 delete CQ, 5 defer), QID 13:8
0x150    QOP_RESULT      RO    busy 31, result 3:0
0x180    EVT_HEAD        RO    valid 31, overflow 30, CQ 28, type 27:24,
                               reason 23:22, QID 21:16, value 15:0
0x184    EVT_POP         WO    write: drop the event at EVT_HEAD
=======  ==============  ====  =========================================================

FW_STATUS.state is 0 while disabled, 1 while enabling (waiting for ENABLE_ACK), 2
while ready and 3 during a controller reset. Every clearing of CC.EN, from any
state other than disabled, runs the controller reset, so firmware always sees
event 5 and answers RESET_ACK. ENABLE_ACK counts only after event 3, and RESET_ACK
only in state 3; earlier ones are ignored. A failed CC check at enable, or an
admin queue create that the context store refuses, sets CFS, logs event 6 with
value 3 and leaves the controller in state 1 until CC.EN is cleared. A fatal error
sets CFS in every state.

Doorbells take effect only in the ready state. Doorbells already queued when a
controller reset starts still reach the context store; new ones are dropped,
although CSTS.RDY stays 1 until the reset ends. Bits 31:16 of a doorbell value are
ignored, and a doorbell written with a partial strobe is dropped.

Shutdown starts when CC.SHN is written non-zero (01, 10 or 11) in the ready state
with SHST 00. SHUTDOWN_DONE acts only while SHST is 01.

Mailbox
~~~~~~~

MBX_HEAD names a command waiting for firmware. Firmware selects it with CMD_SEL,
reads its dwords, and writes MBX_POP. Commands are not necessarily offered in
fetch order, and they are offered whatever the state of media dispatch. The dwords
read for a tag that was not taken from the mailbox are undefined. Firmware
completes a command with POST_TAG, POST_STATUS and POST_DW0, then POST_GO; POST_RESULT.busy is 1 until the entry is written (or refused), and
only one post may be in progress, so a POST_GO while busy is ignored. A completion
may be posted for any tag taken from the mailbox, in any order. Posting a tag that
is not in use is a firmware error with undefined outcome. A write to MBX_POP while
MBX_HEAD is not valid is ignored.

A write to POST_TAG, POST_STATUS or POST_DW0 is held (its response waits) while a
post is still being handed over. Likewise QOP_BASE_LO, QOP_BASE_HI and QOP_ARG are
held while a queue operation is busy, and AQA, ASQ and ACQ while the admin queues
are being created. A controller reset withdraws a post that was not yet taken and
clears POST_RESULT.busy.

Queue operations
~~~~~~~~~~~~~~~~

Firmware runs Create and Delete I/O queue commands as queue operations before
posting their completion. A write to QOP_CMD starts one; QOP_RESULT.busy is 1
until it ends.

======  ================  =========================================================
result  name              meaning
======  ================  =========================================================
0       OK
1       NO_QUEUE          queue does not exist (or SQ is being deleted)
5       Q_EXISTS          create of a queue that exists
6       BAD_QID           QID above 32
7       BAD_SIZE          size not in 1..1023
8       NO_CQ             create SQ on a CQ that does not exist
9       CQ_IN_USE         delete CQ while an SQ maps to it
10      NOT_OUT           defer with no command of that SQ's CQ outstanding
======  ================  =========================================================

QOP_CMD opcodes 0, 6 and 7, and a QOP_CMD written while busy, are ignored. Create
and delete with QID 0 are refused with BAD_QID because the admin queues belong to
the enable sequence; defer takes QID 0, because an Asynchronous Event Request
arrives on the admin SQ. NS_CFG.LBADS keeps its value when written outside 9 to 12.
A write of NS_CFG.LBADS while Reads or Writes are outstanding may fail some of them
with Invalid Field in Command, because the block sizes a command both when it is
fetched and when it is checked.

Delete SQ returns OK and stops fetching from the SQ. Once QOP_RESULT.busy reads
0, at most one more fetch read of the SQ is issued, for entries that the block had
already taken from it, and every command fetched from the SQ completes normally.
When the completion of the last one is posted (or at once if none is outstanding),
the SQ is removed and event 2 is logged, without waiting for that completion's
entry to be written. Every entry posted after the event is written after that
entry, so firmware posts the Delete I/O SQ completion after the event. Delete CQ is
refused while any SQ, including one being deleted, maps to it.

A new queue starts at head 0, tail 0 and phase 1 whatever the queue held before.

Defer (opcode 5, QID = the command's SQID) returns the CQ credit held by a
long-held command such as an Asynchronous Event Request, so it no longer stalls
the CQ. Its completion is later posted with POST_TAG.deferred = 1, which takes a
CQ slot only if one is free; otherwise POST_RESULT shows CQ full and firmware
retries after the host's next head doorbell for that CQ.

Event log
~~~~~~~~~

Eight events deep. When full, new events are dropped and the overflow bit is set
until the next EVT_POP. Each source has one holding register in front of the log,
drained one event a cycle in this order: controller sequencing, fetch fatal, write
fatal, doorbell, SQ deleted, FTL protocol. A new event from a source whose previous
event still waits is dropped and sets the overflow bit, so events are counted as
lost, never lost silently.

=====  ==============  ===========================================================
type   name            reason, QID and value
=====  ==============  ===========================================================
1      BAD_DOORBELL    reason (doorbell table), QID, the value written; bit 28
                       is 1 for a CQ head doorbell and 0 for an SQ tail doorbell
2      SQ_DELETED      QID
3      ENABLE          controller enable requested; answer with ENABLE_ACK
4      SHUTDOWN        shutdown requested; answer with SHUTDOWN_DONE
5      CTRL_RESET      CC.EN cleared; answer with RESET_ACK
6      FATAL           value: 0 fetch read error, 1 CQ write error,
                       2 MSI-X write error, 3 CC check failed at enable
7      FTL_PROTOCOL    value: tag; a stream packet ended early or late, named a
                       chunk outside its command, or named a tag not at the FTL
                       or not a Read; or a done named a tag not at the FTL
=====  ==============  ===========================================================

Firmware must answer ENABLE, SHUTDOWN and CTRL_RESET. Before RESET_ACK it stops
every host transfer of its own and every queue operation.

Where requests meet
-------------------

==========================================  ====================================================
requests                                    outcome
==========================================  ====================================================
two doorbells to one queue                  applied in the order written
doorbell and queue delete                   in the order they reach the context store; a tail
                                            doorbell after the delete is invalid (reason 0)
firmware post and SQ delete                 the post completes normally; the delete finishes at
                                            the post that leaves the SQ with nothing outstanding
claim and CQ head doorbell                  in the order they reach the context store; a claim
                                            that found no credit sets the CQ blocked until the
                                            next head doorbell, defer or create of that CQ
data, CQ and MSI-X writes                   one write ID, issued in completion order: a CQ entry
                                            follows every data write of its command, and a
                                            message follows the entries it reports
two commands with the same SQID and CID     both are executed and completed; the host must not
                                            reuse a CID still outstanding
completions of one SQ                       in any order
media commands, mailbox and Write data      in no set order; none waits for a resource that
                                            only other commands need
media command transfer and a done or        the tag is at the FTL from the cycle after the
packet of the same tag                      transfer; a done or first beat before that is
                                            dropped
done and a packet of its tag in progress    the done waits until the packet's last beat
credit and the start of a chunk in one      the start uses a credit held before that cycle;
cycle                                       the new credit counts from the next cycle
credit and a controller reset or abort      the credit counts; only ``rst`` clears credits
==========================================  ====================================================
