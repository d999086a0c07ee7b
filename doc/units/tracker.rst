Command tracker
===============

``rnv_tracker`` owns the 128 tags. It gives each fetched entry a tag, keeps the
command in the command store and its identity in the tag table, routes the tag to
the PRP walker or to the firmware mailbox, and turns media dones, firmware posts
and PRP rejections into completion requests for the completion engine. The unit
is split into four modules under a top that holds both memories and their port
arbitration.

=======================  ================================================================
module                   contents
=======================  ================================================================
``rnv_tracker``          fetch beat capture, command store, tag table, read arbitration
``rnv_tracker_tags``     busy and error vectors, free-tag pick, reservation credits
``rnv_tracker_disp``     dispatch queue, release count, ``disp_*``, mailbox
``rnv_tracker_creq``     fence FIFO, post and rejection holding registers, ``creq_*``
``rnv_find``             lowest set bit of a vector, as a binary tree (common)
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
vector.

Command store
-------------

The store is ``rnv_ram_sp`` of 256 words of 256 bits, addressed ``{tag, half}``.
A fetch beat writes it in the cycle it arrives, with absolute priority.
``prp_cmd_req`` and ``fw_cmd_req`` are each taken into a one-entry holding
register, so their ready is a register output, and the two share the cycles
without a beat round robin. The word read is registered into one 256-bit response
register that both clients see, and the response pulse names its owner.

=========  =========================================================
cycle      event
=========  =========================================================
0          request accepted into the holding register
1          store read, when no fetch beat arrives
2          store output registered
3          ``prp_cmd_rsp_valid`` or ``fw_cmd_rsp_valid``
=========  =========================================================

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
=================  ======  =============================================

The tracker writes the whole word one cycle after a kept second half, from the
SQID, CID and opcode class it captured from the first half, and clears the PRP
fields. ``ttw`` writes only its three fields through the write mask. The fill write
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

Kept entries enter a 16-place ``rnv_fifo`` as ``{media, tag}`` in fetch order. An
entry is media when its SQID is not 0 and its opcode is 0x00, 0x01 or 0x02.
``cons_done_count`` adds to a release count, and the head leaves only while that
count is not zero and ``ctl_stop`` is low. A media head moves into the ``disp_*``
output register when that register is empty or being taken. Any other head sets
its tag's bit in the 128-bit mailbox pending vector and never waits. Dropped
entries never enter the queue.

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

The pick uses two instances of the finder, one on the pending vector masked by
the tags above the last pick. A pending tag therefore waits for at most 127 other
presentations.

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

Controller stop and clear
-------------------------

While ``ctl_stop`` is high no entry leaves the dispatch queue. A ``disp_valid``
already raised stays until taken, and the mailbox keeps presenting tags that are
already pending. ``ctl_clear`` frees every tag, clears the error and pending
vectors, both FIFOs, the release count, the credits, every holding register and
every output valid. The memories keep their contents.

State
-----

The synthesized unit has 1,406 registers outside the two macros.

===================================  =========  =======================================
item                                 flops      note
===================================  =========  =======================================
busy, error, mailbox pending         384        one bit per tag each
dispatch queue                       142        16 x 8 and pointers
fence FIFO                           251        8 x 30 and pointers
command store response               256        shared by both readers
completion holding, stage, output    216        post, rejection, read stage, ``creq_*``
other control and capture            about 160  capture, holding and response registers
===================================  =========  =======================================

Verification
------------

The unit testbench (``dv/unit/tracker``) plays fetch, the PRP walker, the write
unit with its counts, M2H, firmware and the completion engine, and predicts
every completion payload, the dispatch order, the mailbox contents and the busy
count from its own model. The bound checker (``dv/checkers/rnv_tracker_checker.sv``)
carries the handshake, FIFO, allocation, reservation, fence order and table
collision properties.

==========================  =================================================================
phase                       what it covers
==========================  =================================================================
one Read                    completion within 4 cycles of the fence (3 measured)
random traffic              6,000 entries, drops, rejections, data errors, random stops
backpressure                1,500 entries with a slow completion engine, reaching all 128
                            tags busy and a full fence FIFO
round robin                 mailbox order after a partly served batch is refilled
controller clear            clear with tags busy, then traffic again
reset                       reset input in mid-traffic, requests in the first cycle after it
==========================  =================================================================

Run it with the simulator on ``dv/unit/tracker/tb.f``, top ``tb_tracker``. Each
seed takes about two seconds and ends with the count of passed and failed checks.
The testbench also runs in Verilator with ``--timing``.
