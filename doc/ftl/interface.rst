FTL interface specification
===========================

The Rottnest FTL is a hardware flash translation layer for a DRAM-less SSD. It
takes Read, Write and Flush commands on the media interface of Rottnest-NVMe,
maps each 4 KiB logical unit to a flash page position, buffers host data, drives
a NAND back end through an operation port, keeps its map on flash with a cache in
map memory, and reclaims space by garbage collection (GC). Firmware configures it,
loads its tables, issues range and raw operations and owns persistence. This page
specifies what you see at its ports and registers.

Everything runs on ``clk`` (333 MHz). ``rst`` is synchronous and active high.

Configuration
-------------

==========================  ===========================================================
item                        value
==========================  ===========================================================
namespace                   one (NSID 1), LBA size 512 B or 4 KiB (LBADS 9 to 12)
mapping unit                4 KiB, one logical unit number (LPN) of 28 bits
page                        4 units (16 KiB) on one die, the back end's program unit
dies                        up to 16
superblock                  one block on every good die; up to 1,024 superblocks of up
                            to 4,096 pages
physical unit number (PPN)  {superblock 27:18, page 17:6, die 5:2, unit 1:0}
map segment                 1,024 entries of 32 bits (4 KiB), stored on flash as one unit
map cache                   1 to 4,096 frames of 4 KiB in map memory
data buffer                 32 slots of 4 KiB
tags                        128, as on the media interface
flash operations            32 in flight, at most two per die
unit metadata               96 bits: name 31:0, sequence 79:32, kind 95:80
==========================  ===========================================================

Ports
-----

All handshakes follow AXI rules: a transfer happens in a cycle where valid and
ready are both high, and a valid, once raised, stays high with its payload
unchanged until the transfer. Every valid and ready output is low while ``rst``
is high.

==========================  ====  ==========================================================
port group                  dir   use
==========================  ====  ==========================================================
``clk``, ``rst``            in    clock and synchronous reset
``s_media_cmd_*``                 media command (valid/ready)
``s_axis_h2m_*``                  AXI4-Stream, Write data from the host interface
``h2m_credit``              out   one pulse per chunk credit
``m_axis_m2h_*``                  AXI4-Stream, Read data to the host interface
``m_media_done_*``                media done (valid/ready)
``media_abort_req``         in    level, drop every tag
``media_abort_ack``         out   level, every tag is dropped
``m_map_*``                       AXI4 master, 64-bit address, 64-bit data, 2-bit ID
``m_flash_cmd_*``                 flash operation (valid/ready)
``m_axis_fprog_*``                AXI4-Stream, 256-bit program data
``s_axis_fread_*``                AXI4-Stream, 256-bit read data
``s_flash_done_*``                flash operation done (valid/ready)
``s_fw_*``                        AXI4-Lite slave, 12-bit address, 32-bit data: firmware
``fw_irq``                  out   level, firmware attention
==========================  ====  ==========================================================

The FTL cannot tell a stale response from a new one, so the host interface, the
map memory and the flash back end must be reset together with it.

Media interface
---------------

The media ports are those of the Rottnest-NVMe Interface specification (sections
Media command, Data streams, Media done, Media abort and Tags at the FTL), seen
from the other side, with the same names except that each ``m_`` becomes ``s_``
and each ``s_`` becomes ``m_``. The FTL keeps every rule given there for the FTL.
Chunks follow the namespace's 4 KiB units: chunk k of a command is the part of
its data in unit (first unit + k), where the first unit is SLBA >> (12 - LBADS).
The first and last chunks can be shorter, in multiples of 512 bytes, and a
packet's byte 0 is the chunk's first data byte. The chunk index has 6 bits
(0 to 32). ``s_axis_h2m_tuser`` is {flag, chunk} (7 bits) and
``m_axis_m2h_tuser`` the chunk (6 bits).

H2M credits
~~~~~~~~~~~

The FTL pulses ``h2m_credit`` for one cycle for each credit, and grants a credit
only when it has reserved buffer room for one whole chunk. The host interface
starts a chunk's host reads only with a credit in hand, and every chunk it starts
ends as one packet. At most 32 credits are outstanding (granted, and the packet
they pay for not yet begun). Both sides clear the count on ``rst`` only; a
controller reset and a media abort leave it unchanged. The FTL takes every beat
offered on ``s_axis_h2m`` with ``s_axis_h2m_tready`` low for at most 16 cycles at
a time, inside and between packets. It grants credits as its room allows and never
waits for a done to be accepted or for ``m_axis_m2h`` to do so, because the host
interface holds a Write's done until that Write's last chunk has been sent.

Command checks
~~~~~~~~~~~~~~

A media command is taken while the FTL is enabled and not paused, and is checked
in this order. A failing Write gets its done at once and its data is discarded. A
failing Read sends each of its chunks as zeros and then its done.

===============================================  ============================  ========
check                                            status                        field
===============================================  ============================  ========
opcode not 0x00, 0x01 or 0x02                    Invalid Command Opcode        0x4001
NSID not 1 (Flush also takes 0xFFFFFFFF)         Invalid Namespace or Format   0x400B
Read or Write with (SLBA + NLB) >>               LBA Out of Range              0x4080
(12 - LBADS) not below CAPACITY
===============================================  ============================  ========

NLB comes from ``s_media_cmd_len`` ((NLB + 1) << LBADS), and the sum is taken on
the full 64-bit SLBA and does not wrap, so a sum past 2^64 - 1 is out of range.
Every status in this specification is the 15-bit field {DNR, M, CRD, SCT, SC},
and every error the FTL reports sets DNR, because a retry meets the same
condition.

The FTL works on at most eight Flushes and Writes with FUA at a time. While it
works on eight and no abort is requested, ``s_media_cmd_ready`` is low whenever
the offered command is a Flush or a Write with FUA, and other commands are taken
as usual. The ready is high for such a command again, the other conditions
allowing, by the cycle in which the done of one of the eight is first offered. A
command that finds no room therefore waits on the port and is never taken and then
held, so the checks of a taken command never hold back a packet of its tag.

Reads
~~~~~

Each unit of a Read is looked up in the map. An UNMAPPED unit returns zeros. An
UNCORRECTABLE unit returns zeros and fails the Read with Unrecovered Read Error
(0x4281). A mapped unit is read from the buffer while its page is not yet
programmed, and from flash otherwise; a flash read whose data is uncorrectable,
or erased, also returns zeros, fails the Read with Unrecovered Read Error and logs
an event. Each chunk goes out as one packet once its unit's data is ready, so
chunks of one Read leave in any order. The done follows the last beat of the last
chunk.

Writes
~~~~~~

Each chunk of a Write lands in a buffer slot at its offset in the unit. A unit
that the chunk covers only in part is completed from the unit's current data
(zeros if it is UNMAPPED) before it is written. A Write is done when every unit is
written to the map and the map write is acknowledged by map memory (volatile write
cache). A Write with FUA (CDW12 bit 30) is done only when the pages holding its
units are also programmed. A flagged chunk is discarded and its sectors keep their
old data; the rest of the Write goes on. After a done with an error the FTL still
accepts, and discards, the rest of the Write's data.

A partial unit whose current data is uncorrectable, or UNCORRECTABLE in the map,
is not written; the map keeps its entry and the Write fails with Write Fault
(0x4280). While the FTL is read-only every Write fails with Write Fault.

Write streams
~~~~~~~~~~~~~

Host units, GC relocations and map segments are written by three streams, each
with an open superblock of its own. A stream fills page p on every good die of
its superblock in die order, units 0 to 3, then page p + 1. A page is programmed
when all its positions are written to the map or padded. An open page that gets
no new position for IDLE_TIME x 256 cycles is padded and programmed. A unit whose
program failed is written again to a later page of its stream.

Flush
~~~~~

A Flush is done when every unit of every Write whose done was given before the
Flush's media command was accepted is programmed. Open pages are padded to get
there. Writes in flight with the Flush may or may not be covered.

Status
~~~~~~

A command whose units fail in different ways completes with the status of one of
them, except that Internal Error (0x4006) wins over every other. After a map
memory error every command in flight and every later command completes with
Internal Error. Every Read, whatever its status, sends each of its chunks once
before its done, with zeros where the data is lost.

Abort
~~~~~

On ``media_abort_req`` the FTL finishes any packet in progress on
``m_axis_m2h``, drops every tag, discards flash data that later arrives for a
dropped Read, pads every page position a dropped Write holds but has not written to
the map (once the position's merge read or fill has finished), and raises
``media_abort_ack``. It takes ``s_axis_h2m`` under the 16-cycle rule before,
during and after the abort, and discards every packet of a dropped tag. A packet
names its tag and chunk but not its command, so every chunk of a dropped tag,
whenever the host interface started it, must end before the interface offers a
command on that tag again, and before it raises the next request. From the second
cycle of the request until it falls, ``s_media_cmd_ready`` is high, and no rule
that holds it low at other times (ENABLE, PAUSE) applies. A command taken while
the request is high is dropped with no done, and the acknowledge rises only while
no command is offered. Units already written to the map stay and are programmed.
Flash and map operations in flight finish inside the FTL, cut off from their
tags. Credits are kept. The FTL lowers the acknowledge after the request falls.

Flash port
----------

The FTL drives a NAND back end (channel controllers with ECC) through an
operation port. An operation names a die, a block (the superblock number) and a
page. The back end executes the operations of one die in the order it accepted
them, and protects each unit's metadata by a code of its own, so a unit can lose
its data and keep its metadata.

Flash commands
~~~~~~~~~~~~~~

========================  =====  ====================================================
signal                    width  meaning
========================  =====  ====================================================
``m_flash_cmd_id``        5      operation id
``m_flash_cmd_op``        2      0 read, 1 program, 2 erase
``m_flash_cmd_die``       4      die
``m_flash_cmd_block``     10     block, the superblock number
``m_flash_cmd_page``      12     page in the block (0 for an erase)
``m_flash_cmd_units``     4      read: the units to read; program: 0xF; erase: 0
========================  =====  ====================================================

An id is in use from its command transfer until its done is accepted, and is not
reused while in use. The FTL keeps at most two operations in use per die. Within
a block, programs are issued in page order and every page is programmed once
between erases. A read never names a page that is not programmed. An erase is
issued only for a block that no operation in use names.

Program data
~~~~~~~~~~~~

Each program sends four packets on ``m_axis_fprog``, one per unit in unit order,
each of 128 beats of 32 bytes. Programs send their packets in the order their
commands transferred, and only after their command transferred. ``tid`` is the
operation id, ``tdest`` the unit, and ``tuser`` (96 bits) carries the unit's
metadata on the ``tlast`` beat. A pad unit has zero data and metadata {kind pad,
sequence 0, name 0}.

Read data
~~~~~~~~~

Each read returns one packet per unit named in its command, in unit order, on
``s_axis_fread``, 128 beats each. Packets of different operations may interleave
at packet boundaries. ``tid`` is the operation id and ``tdest`` the unit. On the
``tlast`` beat ``tuser`` (100 bits) carries the metadata in bits 95:0, the data
status in bits 97:96 and the metadata status in bits 99:98.

======  =============  ======================================================
status  name           meaning
======  =============  ======================================================
0       CLEAN          read without correction
1       CORRECTED      corrected by ECC
2       UNCORRECTABLE  the data (or metadata) is lost; its bits are undefined
3       ERASED         the unit reads as erased
======  =============  ======================================================

Flash done
~~~~~~~~~~

``s_flash_done_id`` and ``s_flash_done_status`` end an operation: 0 done, 1
program failed, 2 erase failed. A read's done follows the last beat of its last
packet. The FTL accepts every done and every read beat without waiting for any
other port of the back end.

Map memory
----------

The map memory holds the segment directory, the cached segment frames and their
frame table, and the raw-operation buffers. Firmware places it in the Host Memory
Buffer or in on-chip SRAM. The FTL reads and writes it through ``m_map``.

=====  ==========================================================================
ID     traffic
=====  ==========================================================================
0      single 64-bit beats: map entries and directory entries (4-byte strobe),
       frame-table entries (8-byte strobe)
1      4 KiB moves as bursts of 64 beats (512 bytes), INCR, size 3, never crossing
       4 KiB
=====  ==========================================================================

Responses on one read ID return in order, and B responses of one write ID in
order. The FTL relies on no order between IDs. A read
issued after the B response of a write to the same bytes must return the written
data. Any other response than OKAY is fatal: the FTL logs MAP_ERROR, sets
FTL_STATUS.FATAL, issues no new map memory transaction, and completes every
command in flight and every later one with Internal Error. The budgets assume 300
cycles of read latency.

Layout
~~~~~~

================  ===================================  ==================================
region            address                              contents
================  ===================================  ==================================
directory         DIR_BASE + 4 x segment               one 32-bit entry per segment,
                                                       segments 0 to (CAPACITY - 1) / 1024
frame table       FTAB_BASE + 8 x frame                segment 31:0, clean copy 63:32
frames            FRAME_BASE + 4096 x frame            1,024 map entries of one segment
raw buffer        GCOP_ADDR (+ 4096 x unit)            data of a raw read or program
================  ===================================  ==================================

All bases are 4 KiB aligned and the regions must not overlap. A map entry is a PPN
(bits 31:30 = 00, PPN in bits 27:0), UNMAPPED (0xFFFFFFFF) or UNCORRECTABLE
(0xFFFFFFFE). A directory entry is a flash PPN (bits 31:30 = 00), a frame (bits
31:30 = 01, frame in bits 11:0), NEVER_WRITTEN (0xFFFFFFFF) or SEG_LOST
(0xFFFFFFFE). A segment that is NEVER_WRITTEN loads as all UNMAPPED. A segment
that is SEG_LOST, or whose flash copy reads uncorrectable, loads as all
UNCORRECTABLE with event SEG_UNCORR, and its frame is dirty, so that the new
contents are written back.

Before enabling the FTL firmware must fill the directory, with NEVER_WRITTEN for a
new drive, and with flash PPNs, NEVER_WRITTEN or SEG_LOST otherwise. The
directory must hold no frame entry at enable, because the FTL starts with every
frame empty. The frame table and the frames need no initial value.

To save the directory, firmware runs a flush-all with the FTL paused, then copies
the directory, replacing each frame entry by the clean copy in that frame's
frame-table entry.

The cache takes frames for new segments in FIFO order, writing a dirty frame back
first. It locks the next frame's segment at once and waits until every operation
already in flight on that segment has finished (a held LPN lock counts as in
flight), while new operations on the segment wait for the lock to fall. A segment
is loaded once however many operations miss on it, and no segment is loaded and
written back or relocated at the same time.

Firmware registers
------------------

The slave takes one read and one write at a time, and every access gets OKAY.
Only full 32-bit writes change a register. A read of an unmapped or write-only
address returns 0, and a write to an unmapped or read-only address is ignored.
64-bit values are two dwords, low first; a read of the low dword latches the high
one. Registers marked with * accept writes only while FTL_STATUS.ENABLED is 0,
and ignore them otherwise. Registers reset to 0 unless a reset value is given.
A write of NS_CFG.LBADS outside 9 to 12, or of FRAMES outside 1 to 4,096, keeps
the old value.

=======  ===============  ====  ================================================================
offset   name             acc   fields
=======  ===============  ====  ================================================================
0x000    FTL_CTRL         RW    ENABLE 0, PAUSE 1 (reset 0)
0x004    FTL_STATUS       RO    ENABLED 0, PAUSED 1, IDLE 2, FATAL 3, READ_ONLY 4, GC_ACTIVE 5,
                                FLUSH_BUSY 6
0x008    IRQ_STATUS       RW1C  EVENT 0, ROP_DONE 1, GCOP_DONE 2, FLUSH_DONE 3, FATAL 4;
                                EVENT and FATAL are levels that a write does not clear
0x00C    IRQ_ENABLE       RW    same bits; ``fw_irq`` = OR of status AND enable
0x010    NS_CFG           RW*   LBADS 3:0 (9 to 12, reset 9)
0x014    CAPACITY         RW*   namespace size in 4 KiB units, 28:0 (reset 0)
0x018    GEOMETRY         RW*   LAST_PAGE 11:0 (pages per block - 1), DIE_MASK 31:16
0x01C    GC_WM0           RW    START 10:0, STOP 26:16 (free superblocks)
0x020    GC_WM1           RW    URGENT 10:0, RESERVE 26:16
0x024    GC_CFG           RW*   BUCKET_SHIFT 4:0
0x028    IDLE_TIME        RW    15:0, in units of 256 cycles; 0 never pads
0x030    DIR_BASE         RW*   64-bit, bits 11:0 read 0
0x038    FTAB_BASE        RW*   64-bit, bits 11:0 read 0
0x040    FRAME_BASE       RW*   64-bit, bits 11:0 read 0
0x048    FRAMES           RW*   number of frames 12:0 (1 to 4,096, reset 1)
0x050    SEQ              RW*   64-bit, bits 47:0: the next sequence number; a write of the
                                high dword loads both
0x060    SB_SEL           RW    superblock 9:0; a write reads its entry into SB_ENTRY
0x064    SB_ENTRY_LO      RW*   VPC 18:0, STATE 22:20, MAP 23
0x068    SB_ENTRY_HI      RW*   ERASES 15:0, DIES 31:16; a write stores SB_ENTRY at SB_SEL
0x06C    FREE_PUSH        WO*   superblock 9:0, appended to the free FIFO
0x070    FREE_COUNT       RO    superblocks in the free FIFO, 10:0
0x080    ROP_LPN          RW    first LPN 27:0
0x084    ROP_COUNT        RW    number of LPNs 28:0
0x088    ROP_CMD          WO    op 1:0 (1 unmap, 2 mark uncorrectable) starts it
0x08C    ROP_STATUS       RO    BUSY 0, REFUSED 1, FAILED 2
0x090    ROP_SEQ          RO    64-bit, bits 47:0: sequence number taken by the last range
                                operation that ended (0 after reset)
0x0A0    GCOP_ADDR        RW    64-bit raw buffer address, bits 11:0 read 0
0x0A8    GCOP_TARGET      RW    a PPN: unit 1:0, die 5:2, page 17:6, superblock 27:18
0x0AC    GCOP_UNITS       RW    units of a raw program 3:0
0x0B0    GCOP_NAME        RW    metadata name of a raw program
0x0B4    GCOP_CMD         WO    op 2:0 (1 relocate, 2 release, 3 raw read, 4 raw program,
                                5 raw erase) starts it
0x0B8    GCOP_STATUS      RO    BUSY 0, RESULT 2:1, DSTAT 5:4, MSTAT 7:6
0x0BC    GCOP_META0..2    RO    metadata of the last raw read, bits 31:0, 63:32, 95:64
0x0C8    FLUSH_ALL        WO    write 1: start a flush-all
0x100    CNT_HOST_READ    RO    64-bit, bits 47:0: host units read
0x108    CNT_HOST_WRITE   RO    64-bit, bits 47:0: host units written to the map
0x110    CNT_GC_UNITS     RO    64-bit, bits 47:0: GC-stream units programmed
0x118    CNT_MAP_UNITS    RO    64-bit, bits 47:0: map-stream units programmed
0x120    CNT_ERASES       RO    blocks erased
0x124    CNT_PROG_FAILS   RO    failed programs
0x128    CNT_ERASE_FAILS  RO    failed erases
0x12C    CNT_UNCORR       RO    uncorrectable units read (events 1 to 5)
0x180    EVT_HEAD         RO    VALID 31, OVERFLOW 30, TYPE 3:0
0x184    EVT_VALUE        RO    value of the event at EVT_HEAD
0x188    EVT_POP          WO    write: drop the event at EVT_HEAD
=======  ===============  ====  ================================================================

FTL_STATUS.IDLE is 1 while ``media_abort_req`` is low, no command, map, flash, GC,
raw, range or flush-all work is in progress and no stream has a page open. A
relocate or release that waits for its turn is not work in progress.

Counters reset to 0 on ``rst`` only and wrap. The failure counters count every
event of their type, including events the log drops.

Bring-up
~~~~~~~~

After reset the FTL is disabled. Firmware writes the configuration registers,
writes the entry of every superblock 0 to 1,023 through SB_SEL and SB_ENTRY,
pushes the free superblocks on FREE_PUSH in the order they are to be used, fills
the directory, loads SEQ with a value above every sequence number on flash, and
sets ENABLE. The superblock table is a RAM and has no reset value.

==============  =====  ========================================================
state           value  meaning
==============  =====  ========================================================
FREE            0      erased, in the free FIFO
OPEN            1      being written by one stream
CLOSED          2      fully programmed; a GC candidate in the bucket of its VPC
VICTIM          3      being collected
PARKED          4      taken out of GC; firmware releases it
FIRMWARE        5      kept by firmware for raw operations
RETIRED         6      never used
==============  =====  ========================================================

A loaded entry must be consistent: VPC the number of map entries (or, for MAP=1,
directory and frame-table clean copies) that name the superblock, FREE entries
pushed on FREE_PUSH exactly once, DIES a subset of GEOMETRY.DIE_MASK. Clearing
ENABLE stops new media commands, credits and victims; FTL_STATUS.ENABLED falls
when the FTL is idle. Firmware must pause the FTL and wait for FTL_STATUS.PAUSED
before clearing ENABLE.

PAUSE stops new media commands (``s_media_cmd_ready`` stays low) and new victims.
Credits, data of accepted commands, flash work and the current victim carry on.
Once no host or GC unit waits for a position, the open pages of every stream are
padded and programmed, so that the FTL can become idle whatever IDLE_TIME is.
FTL_STATUS.PAUSED is 1 when PAUSE is set and every unit is idle.

Garbage collection
~~~~~~~~~~~~~~~~~~

GC starts when the free count is at or below GC_WM0.START and runs until it is
above GC_WM0.STOP. The victim is a superblock of the lowest non-empty bucket, bucket =
min(VPC >> BUCKET_SHIFT, 31), whose VPC fits the room the GC and map streams
hold. That room is the units left in the GC stream's open superblock plus the
units of every superblock in the free FIFO, less one whole superblock held for
the map stream. A data unit is moved when the map still names its PPN, and a map unit when
the directory or its frame's clean copy does. Moved units take new sequence
numbers. When the VPC reaches zero the scan stops and the host, GC and map streams
are flushed: their open pages are padded and every position granted so far is
programmed, so that no unit loses its last programmed copy with the erase. The
victim's blocks are then erased, its erase count rises by one, and it returns to
the end of the free FIFO without the dies whose program or erase failed.

While the free count is below GC_WM1.URGENT host writes are paced: for a victim with V valid units out of
C, each relocated unit adds C - V to an accumulator and a host unit may take its
place only when the accumulator holds at least V, which it then subtracts. The
host stream never takes a superblock while the free count is at or below
GC_WM1.RESERVE. RESERVE must cover one victim's relocation and the map
write-backs it can cause. When the best victim has no invalid unit and the free
count is at the reserve, or when no victim fits the room and the free count is
at the reserve, the FTL becomes read-only, logs READ_ONLY and fails
Writes until the free count rises above the reserve again.

A unit of a victim that reads uncorrectable with good metadata has its map entry
changed to UNCORRECTABLE (event GC_UNCORR). A unit that loses its metadata cannot
be placed: it is skipped with event META_LOST naming its PPN. If the VPC is not
zero at the end of the scan, the victim is parked (event VPC_LEFT) and GC goes on
with another victim. Firmware finds the LPN, marks it uncorrectable with a range
operation and releases the victim with GCOP release, which erases it.

Range operations
~~~~~~~~~~~~~~~~

ROP_CMD unmaps (writes UNMAPPED) or marks uncorrectable (writes UNCORRECTABLE)
ROP_COUNT LPNs from ROP_LPN, while host commands go on. A write of ROP_CMD while
BUSY is ignored. A range with ROP_COUNT 0 or past CAPACITY is refused at once
(REFUSED). After a map memory error the operation ends with FAILED. ROP_DONE is
set when the operation ends, and the operation takes one sequence number at its
end, which ROP_SEQ then shows. A host Write that reaches an LPN of the active range
waits until the operation ends, so every Write into the range is ordered before
or after it by sequence number. Range operations write nothing to flash, so
firmware must log each one with its ROP_SEQ value. At rebuild an entry of the log
applies to an LPN unless a copy of it has a sequence number above the logged
value.

GC and raw operations
~~~~~~~~~~~~~~~~~~~~~

GCOP_CMD starts one operation; GCOP_DONE is set when it ends, with RESULT 0 done,
1 program failed, 2 erase failed or 3 refused. A write of GCOP_CMD while BUSY is
ignored.

==============  ========================================================================
operation       action
==============  ========================================================================
relocate        collect the CLOSED superblock at GCOP_TARGET next, as the victim after
                the current one, whatever the watermarks; the operation ends when
                that superblock has been collected and erased (RESULT 2 if an erase
                failed), and a target that is not CLOSED is refused
release         erase the PARKED superblock at GCOP_TARGET and return it to the
                free FIFO, whatever its VPC, because firmware has decided that its
                remaining units are dead
raw read        read the unit at GCOP_TARGET into GCOP_ADDR; DSTAT, MSTAT and
                GCOP_META give its status and metadata
raw program     program the page at GCOP_TARGET (unit field ignored), units in
                GCOP_UNITS from GCOP_ADDR + 4096 x unit with metadata {raw, 0,
                GCOP_NAME}, the others as pads
raw erase       erase the block at GCOP_TARGET (superblock and die)
==============  ========================================================================

A relocate written while ENABLE is 0 or PAUSE is 1 stays busy until ENABLE is 1
and PAUSE is 0, unless a map memory error has stopped GC, which refuses it.

Raw operations need a FIRMWARE superblock while the FTL is enabled. While it is
disabled (FTL_STATUS.ENABLED 0), raw read and raw erase take any superblock, which
is how firmware rebuilds the map from flash after a power loss, and raw program
still takes only a FIRMWARE one. Any other target is refused.
Raw programs of one block must go in page order. A raw program needs a buffer
slot for each of its units and can wait while host traffic holds the shared
slots, so firmware pauses the FTL when it needs one promptly.

Flush-all
~~~~~~~~~

A write of 1 to FLUSH_ALL writes back every dirty frame and then programs the
open pages of every stream, padding them. FLUSH_BUSY is 1 until it ends and
FLUSH_DONE is then set. Firmware runs it paused, at shutdown.

Event log
~~~~~~~~~

Eight events deep. When full, new events are dropped and OVERFLOW is set until
the next EVT_POP. Each source holds one event in front of the log, and a new event
from a source whose previous one still waits is dropped and sets OVERFLOW.

=====  ===========  =============================================================
type   name         value
=====  ===========  =============================================================
1      HOST_UNCORR  PPN of a host-read unit that was uncorrectable
2      MERGE_FAIL   LPN of a partial Write unit whose old data was uncorrectable
3      SEG_UNCORR   segment loaded as UNCORRECTABLE, or whose map unit was lost in GC
4      GC_UNCORR    LPN whose entry GC changed to UNCORRECTABLE
5      META_LOST    PPN of a victim unit that lost its metadata
6      VPC_LEFT     superblock parked with units left after its scan
7      PROG_FAIL    PPN of the failed page (unit 0); its units are re-placed
8      ERASE_FAIL   PPN of the failed block (page 0, unit 0); the block is retired
9      MAP_ERROR    0 for a read, 1 for a write response error (fatal)
10     READ_ONLY    free count when the FTL became read-only
11     ERASED_READ  PPN of a mapped host-read unit that read as erased
=====  ===========  =============================================================

Errors
------

================================================  ==============================================
case                                              outcome
================================================  ==============================================
NSID other than 1 (0xFFFFFFFF allowed for Flush)  done with Invalid Namespace or Format (0x400B)
LBA range past CAPACITY                           done with LBA Out of Range (0x4080)
uncorrectable or erased unit on a host read       zeros for its chunk, done with Unrecovered
                                                  Read Error (0x4281), HOST_UNCORR or
                                                  ERASED_READ
UNCORRECTABLE entry on a host read                zeros, Unrecovered Read Error, no event
uncorrectable old copy in a partial-unit merge    Write Fault (0x4280), the map keeps the old
                                                  entry, the position is padded, MERGE_FAIL
uncorrectable map segment on load                 every entry of the segment reads as
                                                  UNCORRECTABLE until rewritten, SEG_UNCORR
uncorrectable unit in a GC scan                   entry changed to UNCORRECTABLE (GC_UNCORR),
                                                  or skipped if the metadata is lost (META_LOST)
program failure                                   units re-placed from their slots by
                                                  compare-and-swap, the die's block in that
                                                  superblock written no further and retired at
                                                  the next erase, PROG_FAIL
erase failure                                     the die's block is retired, the superblock is
                                                  freed with the dies left, ERASE_FAIL
map memory error response                         fatal: every command in flight and every later
                                                  one completes with Internal Error (0x4006), GC
                                                  stops, MAP_ERROR
no reclaimable space                              read-only: Writes done with Write Fault,
                                                  READ_ONLY
================================================  ==============================================

Reset
-----

``rst`` resets every register, counter, credit and queue of the FTL and drops
every tag, operation and slot. It leaves the superblock table contents, the map
memory and the flash unchanged, but the frames' dirty state is lost, so after a
reset that did not follow a flush-all firmware must rebuild the directory from
flash before enabling the FTL. The host interface, the map memory and the back
end must be reset with the FTL. No port accepts a transfer while ``rst`` is high.
From the first cycle after it the firmware slave takes accesses and the FTL takes
credits' packets, dones and read data; media commands wait for ENABLE.

Where requests meet
-------------------

===============================================  ===================================================
requests                                         outcome
===============================================  ===================================================
two Writes to one LPN in flight                  the map writes are serialized by the LPN lock; the
                                                 later one stays and has the higher sequence number;
                                                 which is later is free
Read and Write of one LPN in flight              the Read returns the whole old unit or the whole new
                                                 one
Read accepted after a Write's done               returns the Write's data
two partial Writes to one unit                   the second merges from the first's data, so both
                                                 keep their sectors; their order is free
Write or range operation and GC or               GC's or the re-placement's compare-and-swap fails if
re-placement on one LPN                          the host entry was written first, and its position is
                                                 padded; otherwise the host entry replaces it
range operation and Write on one LPN             serialized by the LPN lock; the later one stays
Read of a unit whose page is not programmed      served from the buffer slot, which stays allocated
                                                 until the read is done
Read and the erase of the unit's superblock      the erase waits until every lookup issued before the
                                                 superblock's count reached zero has its data
Read and a program failure of the unit's page    the slots stay until every unit is re-placed and
                                                 every lookup issued before has its data
map operations and a segment load or             operations on the segment wait; a frame whose
write-back                                       segment has an operation in flight is not replaced
two units of one map word                        independent; each write has its own strobe
operations of one die                            executed in command order; a read may be issued
                                                 ahead of programs the FTL took earlier, because it
                                                 never names an unprogrammed page
readers of one buffered unit                     each pins the slot; it is freed after the last
                                                 reader and its program
streams and superblocks                          each open superblock belongs to one stream; firmware
                                                 superblocks are never written by a stream
Flush and Writes in flight                       covers every Write done before the Flush was
                                                 accepted; the others are free
relocate and the current victim                  the named superblock is the next victim
raw operation and a stream's superblock          refused while enabled
configuration write while enabled                ignored (RW* registers)
media done and a packet of its tag               as the Rottnest-NVMe Interface specification sets
===============================================  ===================================================
