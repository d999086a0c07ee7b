Command tracker
===============

``rnv_tracker`` owns the 128 tags. It gives each fetched entry a tag, keeps the
command in the command store and its identity in the tag table, classes each media
command by the PRP layout it will need, releases every entry once its consume is
done, and hands the tag to the PRP walker or to the firmware mailbox. It also turns
media dones, firmware posts and PRP rejections into completion requests for the
completion engine. The unit is split into five modules under a top that holds both
memories, their port arbitration and the class stage.

=======================  ================================================================
module                   contents
=======================  ================================================================
``rnv_tracker``          fetch beat capture, class stage, command store with lane writes,
                         tag table, read arbitration
``rnv_tracker_tags``     busy and error vectors, free-tag pick, reservation credits
``rnv_tracker_disp``     dispatch queue, release count, mailbox presentation
``rnv_tracker_pick``     wait state of each tag (media class or mailbox), round-robin
                         pick, ``disp_*``, list credit
``rnv_tracker_creq``     fence FIFO, post and rejection holding registers, ``creq_*``
``rnv_rr_find``          round-robin pick over a vector, two ``rnv_find`` trees (common)
=======================  ================================================================

Tags and reservations
---------------------

A tag is busy from the first half of its entry until ``tag_free_valid`` names
it, or until the second half arrives with ``fbeat_drop``. The lowest free tag is
found by a seven-level tree over the busy vector and registered, so allocation on
a first-half beat only decodes a register. The pick registered in an allocation
cycle still names the tag just taken, so it is marked stale for one cycle. The
second half of the entry fills that cycle, and the next first half finds a fresh
pick. The error bit of a tag is cleared when the tag is taken and set by any of
``wr_err_valid``, ``h2m_err_valid`` and ``ftl_err_valid``, which may all arrive in
one cycle.

``rsv_avail`` is the smallest of 4 and two registered credit counters.

===============  ==============  =========================================================
counter          value at reset  changes
===============  ==============  =========================================================
tag credit       128             minus ``rsv_count``, plus ``unrsv_count``, plus each tag
                                 freed by a drop or ``tag_free_valid``
place credit     16              minus ``rsv_count``, plus ``unrsv_count``, plus each
                                 dropped entry and each entry leaving the dispatch queue
===============  ==============  =========================================================

A delivered entry moves one reservation to a busy tag and a queue place, so it
leaves both counters unchanged. ``busy_tags`` is a counter kept beside the busy
vector. Because an entry leaves the dispatch queue as soon as its consume is done,
whatever the PRP walker is doing, a place is never held for long.

``rsv_avail_io`` is the count that the fetch unit uses for I/O SQs. It equals
``rsv_avail`` while no tag is in dispatch state. While any tag is, it is computed
with the tag credit less 4 (floored at 0), so I/O SQs leave four tags to the admin
SQ even when the FTL takes no media command. The flag that selects it is a
register loaded with the OR of the dispatch state, so it follows a change of the
state by one cycle.

Classification
--------------

Each kept entry gets a class from its opcode, SQID, PRP1 bits 11:0, NLB and
``cfg_lbads``. A Read or Write from an I/O SQ whose size
``(NLB + 1) << cfg_lbads`` is at most 128 KiB spans
``ceil((PRP1[11:0] + size) / 4096)`` pages. One or two pages give class 0 (plain),
three or four give class 1 (short list) and five or more give class 2 (long list).
Every other media command, a Flush or an oversized Read or Write, is plain. The size
is computed in 32 bits, which is exact for every value of the 4-bit ``cfg_lbads``,
so a large NLB never wraps into a short length.

The work is spread over the entry's beats so that no path is long.

=============  =================================================================
cycle          action
=============  =================================================================
first half     register PRP1 bits 11:0, the Read or Write flag and the Write flag
               with the SQID, CID and media flag
second half S  register NLB + 1
S + 1          shift by ``cfg_lbads``, compare with 128 KiB, add the offset,
               compare the span with 8 and 16 KiB; fill the tag table and push
               ``{Write, class, tag}`` into the dispatch queue
=============  =================================================================

The next first half can arrive in S + 1, and it overwrites the first-half
registers only at the end of that cycle, so the class stage still reads the
entry's own offset. Second halves are at least two cycles apart. The class that
the tracker gives goes out with ``disp_class``, and the walker rejects a command
whose class at check differs, which only a change of ``cfg_lbads`` between the
two can cause.

Command store
-------------

The store is ``rnv_ram_sp`` of 256 words of 256 bits, addressed ``{tag, half}``.
A fetch beat writes it in the cycle it arrives, with absolute priority.
``prp_cmd_req`` and ``fw_cmd_req`` are each taken into a one-entry holding
register, so their ready is a register output, and the two share the cycles
without a beat round robin. The word read is registered into one 256-bit response
register that both clients see, and the response pulse names its owner.

=========  =========================================================
cycle      read
=========  =========================================================
0          request accepted into the holding register
1          store read, when no fetch beat arrives
2          store output registered
3          ``prp_cmd_rsp_valid`` or ``fw_cmd_rsp_valid``
=========  =========================================================

The walker's port also writes one 64-bit lane (``prp_cmd_req_write``), which the
walker uses to keep a short PRP list in the command. The macro has no write mask,
so the tracker reads the word, replaces the lane as the word enters the response
register, and writes the response register back.

=========  ===================================================================
cycle      lane write
=========  ===================================================================
0          request accepted, with its lane and 64-bit value
1          store read, when no fetch beat arrives
2          store output registered with the lane replaced
3 or later write-back, in the first cycle without a fetch beat
next       ``prp_cmd_rsp_valid`` (its data is the merged word, and has no use)
=========  ===================================================================

From the read until the write-back the store serves no other read, so nothing can
overwrite the response register while it holds the word being merged. The write
request stays in its holding register until the write-back, so ``prp_cmd_req_ready``
is low all that time. Fetch beats still go first. The read-modify-write is safe
against them, because the walker writes lanes only of a tag it was given and a
fetch beat writes only a tag that was free, so no beat touches the word in flight.
Any read of the word accepted after the write request, from either client,
returns the new lane.

Tag table
---------

The table is ``rnv_ram_1r1w`` of 128 words of 64 bits, one per tag.

=================  ======  =============================================
field              bits    written by
=================  ======  =============================================
SQID               5:0     tracker, at the entry's second half
CID                21:6    tracker
media flag         22      tracker
byte length        40:23   PRP walker (``ttw``)
PRP slot           43:41   PRP walker
slot valid         44      PRP walker
Write flag         45      PRP walker (``ttw_write``), read as ``ttr_rsp_write``
unit offset        48:46   PRP walker (``ttw_unit_offset``), read as
                           ``ttr_rsp_unit_offset``
=================  ======  =============================================

The tracker writes the whole word one cycle after a kept second half, from the
SQID, CID and opcode class it captured from the first half, and clears the PRP
fields. ``ttw`` writes only its five fields through the write mask. The fill write
owns the write port, so ``ttw_ready`` is low in that cycle only, and since second
halves are at least two cycles apart ``ttw`` never waits two cycles in a row.

The read port serves the completion path, ``ttr`` (held like the store requests)
and the mailbox SQID lookup, round robin. A reader whose tag is being written in
the same cycle is held back one cycle, because the memory must never read and
write one word in a cycle. As a result a ``ttr`` accepted together with a ``ttw``
of the same tag returns the new fields. Only the completion path and ``ttr`` can
meet a write under the interface rules (a table write after a rejection of the
same tag, or ``ttr`` beside ``ttw``). The mailbox guard costs one comparator and
keeps the rule true for any neighbour.

Dispatch queue
--------------

Kept entries enter a 16-place ``rnv_fifo`` as ``{Write, kind, tag}`` in fetch
order, where the kind is the class of a media command or 3 for a mailbox command.
An entry is media when its SQID is not 0 and its opcode is 0x00, 0x01 or 0x02.
``cons_done_count`` adds to a release count, and the head leaves whenever that
count is not zero and ``ctl_stop`` is low. It never waits for anything else. A
media head sets the tag's wait state to its class, or to long Write for a long list
with the Write flag, and any other head sets it to mailbox pending. Dropped entries
never enter the queue.

Dispatch state and pick
-----------------------

Each tag has three bits of wait state ``{aux, high, low}``, where ``{high, low}`` is
the media class plus one. A tag waits in one place only, so the mailbox and long
Writes share the aux bit.

=====  ==================  =================================================
state  meaning             eligible for the pick
=====  ==================  =================================================
000    nothing waits       no
001    plain               always
010    short list          while the list credit is held
011    long Read           credit held and ``prp_slot_free`` high
111    long Write          credit held, ``prp_slot_free`` and
                           ``prp_write_slot_ok`` high
100    mailbox pending     no, the mailbox reads it (aux and not low)
=====  ==================  =================================================

``prp_write_slot_ok`` is low while Writes hold four of the walker's eight slots. A
long Read is then still eligible whenever a slot is free, so it never waits behind
a long Write, and the round-robin search passes over the waiting long Writes until
a Write gives its slot back.

The pick takes two cycles, so that neither the 128-bit search nor the load sits
behind the other or in front of a port.

==========  =====================================================================
stage       action
==========  =====================================================================
search      every cycle, register the lowest eligible tag above the last pick,
            else the lowest eligible tag, as the candidate (two finders, as in
            the mailbox)
load        when the ``disp_*`` register is empty, ``ctl_stop`` is low and the
            candidate is still eligible, load its tag and class, clear its wait
            state, make it the last pick, and take the credit for a list
==========  =====================================================================

The candidate found in a load cycle is the tag being loaded, so it fails the
eligibility check in the next cycle. The ``disp_*`` register cannot be empty
again before the cycle after that, so the stale candidate costs no throughput,
and the register is loaded at most every second cycle. A raised ``disp_valid``
stays until ``disp_ready``, also while ``ctl_stop`` is high.

The list credit is one flop, set at reset. It is taken in the cycle a class 1 or
2 command is loaded and returned by ``prp_list_done``. So at most one listed
command is in the walker or the ``disp_*`` register, and a long list is loaded only
while a pool slot is free, which stays true because only the listed command can
take a slot. A short list waits only for the credit and a long list also for the
slot, while plain commands pass both.

Mailbox
-------

A four-state machine presents one pending tag at a time.

===========  ===============================================================
state        action
===========  ===============================================================
idle         pick the lowest pending tag above the last pick, else the lowest
             pending tag, and register it
lookup       clear the tag's pending bit, request the table read of its SQID
read         register the SQID, raise ``mbx_valid``
show         hold ``mbx_tag`` and ``mbx_sqid`` until ``mbx_pop``
===========  ===============================================================

The pick uses ``rnv_rr_find``, whose second tree searches the pending vector
(the wait states with aux set and low clear) masked by the tags above the last
pick. The lookup state clears the tag's aux bit. A pending tag therefore waits for at most 127 other
presentations. Mailbox commands never wait for media dispatch, because the queue
head leaves at once.

Completion requests
-------------------

Media dones enter a fence FIFO (``rnv_fifo``, 8 places, 30 bits). Its head is
released when the 8-bit difference ``wr_ack_count - done_fence`` is below 128,
computed from the ``wr_ack_count`` input in the cycle it changes. Firmware posts
and rejections are each taken into a holding register. A three-way round-robin
arbiter loads the winner into a table read stage, which reads SQID and CID when
the ``creq_*`` register will be free in the next cycle. In that next cycle the
request is registered with the table data, and its status is replaced by Data
Transfer Error when the tag's error bit is set. ``creq_fw`` and ``creq_deferred``
come only from a firmware post, and ``creq_dw0`` is 0 for the other sources.

=========  ==================================================================
cycle      event
=========  ==================================================================
A          ``wr_ack_count`` reaches the fence, head released, winner loaded
A + 1      tag table read
A + 2      request registered with SQID, CID and the final status
A + 3      ``creq_valid``
=========  ==================================================================

A request can be issued every second cycle while ``creq_ready`` is high. The
error bit is sampled in cycle A + 2. For a media done it is final by then, because
``wr_err_valid`` arrives with the acknowledgement that releases the fence.
``ftl_err_valid`` comes only for a tag at the FTL, so it never marks a tag that has
been freed and taken again.

Controller stop and clear
-------------------------

While ``ctl_stop`` is high no entry leaves the dispatch queue and no candidate is
loaded. A ``disp_valid`` already raised stays until taken, and the mailbox keeps
presenting tags that are already pending. ``ctl_clear`` frees every tag, clears
the error and wait state vectors, both FIFOs, the release count, the
credits (the list credit returns to held), the candidate, the last pick, the
completion holding registers and every output valid. The memories keep their
contents.

A request that the tracker has accepted on the store (a read or a lane write) or
on ``ttr`` is served and answered even when ``ctl_clear`` comes before its
response, because its client is waiting for it. The holding registers, the lane
write-back and the response pulses are therefore reset by ``rst`` only. A lane
write caught by a clear still writes its word, which belongs to a tag that the
clear has just freed.

State
-----

In release 1.0, synthesis of the unit alone gave 1,796 registers outside the two
macros and closed at 333 MHz with about 0.8 ns to spare at the slow corner, with
the longest path from ``cfg_lbads`` through the class stage into the dispatch
queue. The Write share and the unit offset add 20 flip-flops, measured with a
generic mapping of the unit (1,807 before, 1,827 after). That synthesis has not
been rerun for them.

===================================  =========  =======================================
item                                 flops      note
===================================  =========  =======================================
busy, error                          256        one bit per tag each
wait state                           384        three bits per tag, mailbox pending
                                                included
dispatch queue                       178        16 x 10 and pointers
fence FIFO                           254        8 x 30 and pointers
command store response               256        shared by both readers
lane write request and write-back    68         value, lane, write flag, write-back owed
completion holding, stage, output    217        post, rejection, read stage, ``creq_*``
pick, ``disp_*``, credits            27         candidate, last pick, output, list
                                                credit, waiting flag
class stage                          31         offset, Read or Write flag, Write flag,
                                                NLB + 1
other control and capture            about 143  capture, holding and response registers
===================================  =========  =======================================

==================================  =====  ===============================================
change from release 1.0             flops  reason
==================================  =====  ===============================================
Write flag in every queue place     +16    a long Write waits for the Writes' share of
                                           the slots, so the pick must know it
Write flag in the class stage       +1     the same, captured from the first half
aux bit of the wait state           +128   marks a long Write
mailbox pending vector removed      -128   mailbox pending is a wait state, sharing the
                                           aux bit
``ttr_rsp_unit_offset`` register    +3     the resolution reads the unit offset with the
                                           length
==================================  =====  ===============================================

Verification
------------

The unit testbench (``dv/unit/tracker``) plays fetch, the PRP walker (a plain path,
a list path and the table rereads of chunk resolution, which share its ports), the write unit with its counts, M2H,
firmware and the completion engine. It predicts every completion payload, the
class of every dispatched command, the store contents after lane writes, the
mailbox contents, the admin tag reserve and the busy count from its own model.
The walker model finds a dispatched command by its CID, so the test does not
depend on the tracker's tag choice or dispatch order. The bound checker
(``dv/checkers/rnv_tracker_checker.sv``) carries the handshake, FIFO, allocation,
reservation, fence order and table collision properties, that every error, done,
firmware post and rejection names a busy tag, and for dispatch:
no tag in dispatch state, in the mailbox or on ``disp_*`` before the consume that
covers it, one place per tag, loads only into an empty register and never while
stopped, at most one listed command out, long lists only with ``prp_slot_free``,
long Writes only with ``prp_write_slot_ok``, the aux bit only in the mailbox and
long Write states, the exact ``rsv_avail_io``, and lane writes with no read between
the read and the write-back. The table checks include the unit offset.

==========================  =================================================================
phase                       what it covers
==========================  =================================================================
one Read                    completion within 4 cycles of the fence (3 measured)
classification corners      100 to 180 commands per LBADS (0, 9 to 12, 15) with sizes one block
                            either side of 4, 8, 12, 16, 20, 128 and 132 KiB less the offset,
                            offsets from 0 to 4095, the largest NLB, Flush and other opcodes
random traffic              6,000 entries, drops, rejections, data errors, random stops, a
                            pool slot and the Writes' share that come and go, lane writes of
                            short lists and extra lanes, firmware rereads beside them
backpressure                1,500 entries with a slow completion engine, reaching all 128
                            tags busy and a full fence FIFO
table rereads               1,500 entries that stay long at the media while the walker
                            rereads their table entries in bursts of 2 to 6, each read
                            presented in the cycle after the one before is taken, so that
                            reads of another tag wait while completion and mailbox reads
                            hold the port. Every answer must carry the fields of its own tag.
mailbox past media          the walker holds ``disp_ready`` low while I/O SQs fill 124 tags
                            with media commands, then 60 admin commands pass the mailbox
list credit                 a listed command held in the walker, plain commands pass, no
                            other list is taken
no pool slot                ``prp_slot_free`` low, plain commands and short lists pass, no
                            long list is taken
Write share                 1,000 entries of 20 to 128 KiB that stay long at the media,
                            against a model of the eight slots, each held until its tag is
                            freed. A long Write must be loaded only while Writes hold fewer
                            than four, Writes must reach four, and long Reads must be loaded
                            past long Writes that wait for their share
dispatch round robin        order after a partly taken batch is refilled with low tags
mailbox round robin         mailbox order after a partly served batch is refilled
controller clear            clear with tags busy, then a lane write, a firmware read and a
                            table read accepted 0 to 5 cycles before a clear, each answered
                            once, then traffic again
reset                       reset input in mid-traffic, requests in the first cycle after it
==========================  =================================================================

Run it with the simulator on ``dv/unit/tracker/tb.f``, top ``tb_tracker``. Each
seed takes about four seconds and ends with the count of passed and failed checks.
The testbench also runs in Verilator with ``--timing``.
