Completion engine
=================

``rnv_cpl`` turns each completion request from the tracker into a CQ entry write.
It runs one post at a time against the queue context store, keeps the posted
entries in a two-place queue, and writes the entry at the head of that queue as
one AW and one W beat. Interrupt events, tag releases and firmware results leave
in posting order.

Pipeline
--------

The request is not copied. ``post_valid`` is ``creq_valid`` gated by two
conditions (no post open and a free entry place), so the post starts in the
cycle the request appears. The tracker holds the request until the post
response, and ``creq_ready`` is asserted in exactly that cycle. The entry is
assembled from the held request and the response and pushed into the queue in
the same cycle.

==========================  =====================================================
cycle                       event
==========================  =====================================================
0                           ``creq_valid``, ``post_valid`` (same cycle)
P (response, P >= 1)        ``post_rsp_valid``, ``creq_ready``, entry queued
P + 1                       ``cq_aw_valid`` and ``cq_w_valid`` when the queue was
                            empty
AW accepted at A            ``irq_evt_valid`` at A + 1 when the CQ has interrupts
                            enabled
last of AW and W at B       ``tag_free_valid`` at B + 1, and ``fwpost_rsp_valid``
                            at B + 1 for a firmware post
==========================  =====================================================

The engine adds one cycle to the completion latency (response to AW valid). The
next post may start in the cycle after a response, while the previous entry is
still being written.

Entry format
------------

The 16-byte entry is placed in byte lanes 16 x ``addr[4]`` of the beat and those
16 bytes are strobed. The other 128 bits of the beat are zero.

=====  ==============================================================
dword  contents
=====  ==============================================================
0      ``creq_dw0``
1      0
2      SQID (zero-extended) 31:16, SQHD (zero-extended) 15:0
3      status 31:17, phase 16, CID 15:0
=====  ==============================================================

``cq_aw_addr`` and the phase are taken from the post response unchanged. The
store returns 16-byte aligned slot addresses, so only address bits 63:4 are kept.

State
-----

==============================  =====  =============================================
item                            flops  purpose
==============================  =====  =============================================
entry queue, 2 places           312    address 63:4, phase, SQHD, SQID, CID,
                                       status, DW0, tag, vector, interrupt enable,
                                       firmware flag, busy flag
queue pointers and count        5
post open                       1      one post outstanding on the store port
AW done, W done                 2      head entry progress on the two channels
output pulses and payloads      17     interrupt event, tag release, firmware result
==============================  =====  =============================================

Synthesis of the unit alone gives 338 flops.

Hazards
-------

The post response cannot be held back, so a post is started only when an entry
place is free. At most one entry can be added while a post is open, so two places
are enough for the overlap of one post with the write of the previous entry.

A deferred post that returns ``post_rsp_busy`` is queued as a refusal. It frees
no tag and drives no write. When it reaches the head it is dropped and
``fwpost_rsp_valid`` is pulsed with ``fwpost_rsp_busy`` set. Every firmware
result therefore leaves the queue head, one per cycle at most, in posting order.

AW and W of the head entry are offered together and may be accepted in either
order. The entry leaves the queue only after both, so a tag is never released
before its AW and W were both accepted. The AW of the next entry waits for the
head entry to leave.

``ctl_clear`` empties the queue, drops a write that is offered but not accepted,
and closes an open post. The write unit is cleared in the same cycle. A post
response that arrives after the clear is ignored.

``sq_cqid_flat`` is not used, because the store finds the CQ of ``post_sqid``
itself.

Checker
-------

``rnv_cpl_checker`` is bound to every instance. It keeps its own shadow of the
posted entries and asserts the following:

* ``creq`` payload is held until accepted, and a deferred request is a firmware
  request.
* Only one post is open. ``post_sqid`` and ``post_deferred`` equal the held
  request, and a busy response comes only for a deferred post.
* The slot address is 16-byte aligned, and the entry queue never overflows.
* AW and W are held stable until accepted.
* ``cq_aw_addr`` and the phase bit equal the post response of that entry, and
  the strobe covers exactly the lanes of ``addr[4]``.
* ``cq_aw_valid`` follows an entry pushed into an empty queue by one cycle.
* ``irq_evt_valid`` comes only after the entry's AW, with its vector, and
  ``tag_free_valid`` only after its AW and W, with its tag.
* Every valid and ready output is low in reset.

Unit test
---------

``tb_cpl`` in ``dv/unit/cpl`` runs 3,000 requests from six SQs on three CQs
with the unit's file list ``dv/unit/cpl/tb.f``. A store model answers each post
after 1 to 8 cycles, keeps a tail and phase per CQ, and refuses half of the
deferred posts. A write sink takes AW and W with random, independent ready. The
testbench predicts every beat (address, data and strobe), checks each CQ's
entries against a host ring model (slot order and phase equal to pass parity),
and checks interrupt events, tag releases and firmware results in order. The
run includes a controller clear with entries held at a stalled sink, a reset in
mid-traffic followed by a request in the first cycle after reset, and a measure
of the response-to-AW latency, which must be 1 cycle.
