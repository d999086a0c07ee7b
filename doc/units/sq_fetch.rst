SQ arbiter and fetch
====================

``rnv_sq_fetch`` picks the next submission queue, reserves tags for it, claims
up to four entries from the queue context store and reads them from host memory
on read ID 0. It forwards every returned beat to the tracker and, once a read has
fully returned, asks the store to advance the SQ head. One claim is open on the
store at a time, while up to four reads are in flight behind it.

Arbitration
-----------

An SQ is eligible when its ``sq_ready`` flag is set and its fetch enable is on
(``fetch_en_admin`` for SQ 0, ``fetch_en_io`` for SQs 1 to 32). An I/O SQ is
eligible only while ``rsv_avail_io`` is not zero, which the tracker holds at zero
while the last four tags are kept for the admin SQ. A round-robin
arbiter over the 33 eligible flags picks a new SQ, and the unit then keeps that
SQ for a burst of up to 2^AB commands (AB is ``cfg_arb_burst``, sampled when the
burst starts; 7 means no limit). The burst ends, and the arbiter picks again
starting after the current SQ, when any of these holds:

* 2^AB commands have been granted in the burst;
* a claim was granted no entries.

While the current SQ is not eligible, the arbiter picks another SQ and that SQ's
burst replaces it. An SQ that becomes eligible again before any other claim was
started keeps the rest of its burst. The zero-grant rule keeps the unit from
claiming the same SQ again while the store's flags catch up. If the current SQ is
the only eligible one when its burst ends, the arbiter picks it again and a new
burst starts.

Claim size
----------

Each claim asks for r entries, where r is the smallest of 4, the reservation count
of the picked SQ (``rsv_avail`` for SQ 0, ``rsv_avail_io`` for the others) and the
commands left in the burst. The unit reserves r tags (``rsv_valid``) in the
cycle the claim is raised, so the tracker always has room for the data. When the
store grants n entries, the difference r - n returns on ``unrsv_valid`` in the
cycle after the response, and no pulse is sent when it is zero.

=======================  ===========================================================
first claim of a burst   AB 0: 1 entry, AB 1: 2 entries, AB 2 or more: 4 entries
later claims             smallest of 4 and the commands left (any AB from 2 up)
every claim              no more than the SQ's count in the cycle before the claim
=======================  ===========================================================

A claim is started only when all of the following are true: no claim is open
and the previous response is at least one cycle old, fewer than four reads are
open, the read address register is empty, the picked SQ's count is not zero, and no
fetch read error has been seen since the last reset or ``ctl_clear``.

Pipeline
--------

=================================  ==================================================
cycle                              event
=================================  ==================================================
0                                  ``sq_ready`` seen, SQ picked
1                                  ``claim_valid``, ``rsv_valid``
R (store response)                 ``claim_rsp_valid``, read recorded
R + 1                              ``fetch_ar_valid`` (n > 0), ``unrsv_valid`` (r > n),
                                   earliest next pick when n = 0
R + 2                              read unit drives ``m_axi_arvalid``, earliest next
                                   pick when the address was accepted at R + 1
beat at B                          ``fbeat_valid`` at B + 1
last beat at L                     consume queued, ``consume_valid`` at L + 1 when no
                                   consume is open
consume response at C              ``cons_done_valid`` at C + 1
=================================  ==================================================

From an idle unit, ``fetch_ar_valid`` therefore follows the ready flag by two
cycles plus the store's time from ``claim_valid`` to its response, and
``m_axi_arvalid`` follows one cycle later. The testbench, whose store answers 8
cycles after the claim, measures 10 cycles to ``fetch_ar_valid``.

Reads and beats
---------------

A granted claim issues one read at ``claim_rsp_addr`` with ``arlen`` = 2n - 1,
two 32-byte beats per entry, and pushes {SQID, n} into a four-place read queue.
The store never grants a range that crosses the ring end or a 4 KiB boundary, so
the unit does not split reads. Responses on ID 0 return in order, so the head of
the read queue always names the read that a beat belongs to.

``fetch_r_ready`` is high whenever the unit is out of reset and ``ctl_clear`` is
low. Every beat is registered and leaves on ``fbeat_*`` one cycle later, with
``fbeat_half`` alternating 0 and 1 within each entry.

A read counts as open from its grant until its consume has been accepted by the
store, or until its last beat when it carried an error. At most four reads are
open, so the read queue and the four-place consume queue can never overflow.

Consumes
--------

When the last beat of a clean read arrives, {SQID, n} moves into the consume
queue. The unit keeps one consume open on the store at a time. When the store
answers, ``cons_done_valid`` pulses in the next cycle with ``cons_done_count`` = n,
so every entry of a clean read is released to the tracker by exactly one pulse.

Shutdown flags
--------------

Two outputs tell the sequencer when I/O fetch has stopped. ``io_ar_pending`` is
high while the open claim is for an I/O SQ and its read has not been accepted,
from ``claim_valid`` to ``fetch_ar_ready`` or to a response that grants nothing.
``io_fetch_open`` is also high while an I/O read is in flight, from its granted
response to its last beat. Both are decoded from flops. Neither rises while
``fetch_en_io`` is low, because no I/O claim can start then.

Read errors
-----------

A beat with ``fetch_r_resp`` other than OKAY marks the rest of its read as failed.
The unit then:

* sets ``fbeat_drop`` on the second half of the entry that contains the errored
  beat and on the second half of every later entry of that read;
* sends no consume and no ``cons_done`` for that read;
* pulses ``fetch_fatal`` once, at the first errored beat after reset or
  ``ctl_clear``;
* starts no further claims until reset or ``ctl_clear``.

Reads already issued complete and are forwarded as usual, with their own errors
marked the same way. Entries of a failed read before the first error are
delivered without the drop flag; they are never covered by a ``cons_done``.

State
-----

==============================  =====  ===============================================
item                            flops  purpose
==============================  =====  ===============================================
beat output register            265    data, SQID, half, drop, valid
read address register           72     address and length (bit 0 is constant)
read queue                      44     four places of {SQID, count}, pointers, count
consume queue                   44     four places of {SQID, count}, pointers, count
arbiter pointer                 33     round-robin mask
burst state                     15     current SQ, commands left, open and no-limit
claim, reservation, consume     37     requests, pulses, open reads, fatal flag
I/O reads in flight             3      count behind ``io_fetch_open``
==============================  =====  ===============================================

Synthesis of the unit alone at 333 MHz gives 504 flops and closes timing with about
0.57 ns to spare, the longest path running from the fetch enables and
``rsv_avail_io`` through the arbiter into its pointer.

Hazards
-------

``rsv_avail`` and ``rsv_avail_io`` reflect a reservation from the cycle after its
pulse. A claim is
decided no earlier than the cycle after the previous claim's response, so the
value used never misses a reservation of this unit. An unreservation that is not
yet reflected only makes the value smaller, which is safe.

``sq_ready`` may lag a claim by a cycle. The unit waits one cycle after each
response before deciding again, and a zero grant ends the burst, so a stale flag
costs at most one empty claim.

A store response cannot be held back. The read queue has a place for every
open read, and the read address register must be empty before a claim starts,
so every response can be taken.

``ctl_clear`` returns every counter, queue, the arbiter pointer and the fatal
flag to their reset values. It must be given only when no read, claim or consume
is open. A claim response arriving after ``ctl_clear`` is ignored and flagged by
the checker.

Verification
------------

The checker ``rnv_sq_fetch_checker`` asserts that handshakes hold, one claim and
one consume are open at a time, claims stay within ``rsv_avail`` (and I/O claims
within ``rsv_avail_io``), the enables and
``sq_ready``, unreservations equal r - n, read lengths are whole entries, the
queues never overflow, ``fetch_r_last`` falls on beat 2n - 1, halves alternate,
drops fall only on second halves and ``fetch_fatal`` pulses once.

The testbench ``tb_sq_fetch`` models the store (rings, tail doorbells, grant
limits from tail, ring end, 4 KiB boundary and random CQ credit), the tracker's
reservations and busy tags, and host memory with random latency and injected
read errors. It checks each claim's SQ and size against a reference round-robin
arbiter, the burst limit for AB = 0, 1, 2, 3, 6 and 7, every unreservation, every
read address and length, every forwarded beat with its half and drop flag, every
consume and ``cons_done``, the fatal pulse count, the idle fetch latency, reset in
mid-traffic and ``ctl_clear`` after each phase. Its tracker model keeps four tags
back from I/O SQs while the reserve is on: with only four tags it checks that the
admin SQ is fetched and no I/O SQ is claimed, and with the reserve switched on and
off under an unlimited burst it checks that admin claims cut into I/O bursts.
