Queue context store
===================

``rnv_qctx`` keeps the state of every SQ and CQ. Pointers, counts, sizes and ring
bases live in one 256 x 64 single-port SRAM (``rnv_ram_sp``). The bits that other
units must see every cycle, or that must clear in one cycle, live in flops
(``rnv_qctx_flags``). The ring arithmetic sits in ``rnv_qctx_calc``.

The store runs one operation at a time. An operation reads up to three words,
computes, writes up to two words and answers its port. Operations are executed in
the order the store accepts them, and each finishes its last write before the
next is accepted, so every read-modify-write is atomic and no client ever sees a
half-updated queue.

Modules
-------

======================  ===========================================================
module                  contents
======================  ===========================================================
``rnv_qctx``            port arbiter, request select, SRAM, response registers
``rnv_qctx_open``       decode and check of the accepted request, and the step 0
                        SRAM access or refusal
``rnv_qctx_step``       steps 1 to 6 of every operation, which drive the SRAM, the
                        flag updates and the responses
``rnv_qctx_state``      sequencer state, operation arguments and the words read
                        from the SRAM
``rnv_qctx_flags``      the per-queue flops described below
``rnv_qctx_calc``       ring arithmetic
======================  ===========================================================

Memory layout
-------------

Queue q owns words 4q to 4q + 3. Words 132 to 255 are unused.

======  =====================  ========================================================
word    contents               fields (bit positions)
======  =====================  ========================================================
4q + 0  SQ q pointer word      tail 9:0, fetch pointer 19:10, head 29:20,
                               outstanding count 37:30, size - 1 47:38
4q + 1  SQ q base word         host address bits 63:12 in 51:0
4q + 2  CQ q pointer word      tail 9:0, head 19:10, phase 20, in-flight count 28:21,
                               size - 1 38:29, vector 44:39, interrupt enable 45
4q + 3  CQ q base word         host address bits 63:12 in 51:0
======  =====================  ========================================================

The SQ outstanding count is the number of commands claimed and not yet posted.
The CQ in-flight count is the number of fetched commands that hold a credit on
the CQ, so it excludes deferred commands. Both counts are 8 bits wide, which
covers the 128 tags.

A create writes both words of the queue, so a queue never depends on what the
SRAM held before. No operation reads a word of a queue whose valid flag is low.

Flops
-----

===============  =====  ============================================================
flop             per    meaning
===============  =====  ============================================================
``sq_valid``     SQ     the SQ exists (also while it is being deleted)
``sq_deleting``  SQ     a delete is waiting for the outstanding count to reach zero
``sq_work``      SQ     tail differs from the fetch pointer
``sq_cqid``      SQ     the CQ of the SQ, 6 bits, driven on ``sq_cqid_flat``
``sq_blocked``   SQ     copy of the blocked flag of the SQ's CQ
``cq_valid``     CQ     the CQ exists
``cq_blocked``   CQ     a claim found no credit on the CQ while entries were waiting
===============  =====  ============================================================

``sq_ready[q]`` is ``sq_valid & ~sq_deleting & sq_work & ~sq_blocked`` of SQ q.
Each SQ keeps its own copy of its CQ's blocked flag so that the ready vector needs
no 33-way multiplexer per SQ. When a CQ's blocked flag changes, every SQ whose
``sq_cqid`` matches that CQ updates its copy in the same cycle, and a created SQ
copies the flag of its CQ. The same 33 comparators answer the CQ-in-use test of a
CQ delete. ``ctl_clear`` clears every valid, deleting, work and blocked flag in
one cycle, ends any operation in progress and drops any response not yet given.
``sq_cqid`` and the SRAM keep their contents.

Request ports and arbitration
-----------------------------

The four ports (``qop``, ``claim``, ``consume``, ``post``) share a round-robin
arbiter. When the store is free, or finishes an operation in the current cycle,
the arbiter picks one port with ``*_valid`` high and registers the choice. The
next cycle raises that port's ``*_ready``, so every ready is a flop output gated
only by reset and ``ctl_clear``. The request is taken in that cycle, which is
step 0 of the operation. A port whose valid falls before its ready rises (a
protocol fault) is skipped.

Every response is a registered one-cycle pulse. A refused claim returns a count of
0 and a refused post returns busy; the other fields of those responses are not
defined.

Steps
-----

Step 0 checks the request against the flops and either refuses it or starts the
first SRAM access. A refused operation answers in step 1. A word read in step s is
captured in step s + 1 and used from step s + 2 on. The table gives the normal
sequence, counted in cycles after the request was taken.

==============  ===========================  ===========================  ==========  ====
operation       reads (step)                 writes (step)                response    last
==============  ===========================  ===========================  ==========  ====
SQ tail         SQ pointer (0)               SQ pointer (3)               3           3
CQ head         CQ pointer (0)               CQ pointer (3)               3           3
create SQ, CQ   none                         base (0), pointer (1)        2           1
delete SQ       SQ pointer (0)               none                         3           2
delete CQ       none                         none                         2           1
defer           CQ pointer (0)               CQ pointer (3)               3           3
claim           CQ ptr (0), SQ ptr (1),      SQ pointer (5),              5           6
                SQ base (2)                  CQ pointer (6)
consume         SQ pointer (0)               SQ pointer (3)               4           3
post            CQ ptr (0), CQ base (1),     CQ pointer (4),              4           5
                SQ ptr (2)                   SQ pointer (5)
==============  ===========================  ===========================  ==========  ====

A claim that grants nothing ends in step 5 without writes, and a deferred post
that finds no credit ends in step 4 without writes. An invalid doorbell or a
defer with nothing in flight ends in step 3 without a write. The next operation
can be taken in the cycle after the last step.

Measured on an idle store in the unit testbench, from the cycle in which the
request's valid rises:

============================  =======  ======
event                         cycles   target
============================  =======  ======
SQ tail doorbell response     4        5
``sq_ready`` after doorbell   5        5
claim response                6        7
post response                 5        5
============================  =======  ======

Arithmetic
----------

The SRAM output is always registered before any arithmetic, and no stage does
more than one 10-bit add with a compare or a small minimum.

Doorbell checks need no modular arithmetic. An SQ tail value V passes the head H
when V lies in the occupied range from H up to, but not including, the old tail
T (``H <= V < T`` when ``H <= T``, else ``V >= H`` or ``V < T``). A CQ head value
releases an unposted slot when it lies strictly between the CQ tail and the old
head.

For a claim, the SQ stage works out the entries that can be taken without passing
the tail or the ring end (tail - fetch when the tail is not behind the fetch
pointer, else size - fetch) and the entries to the 4 KiB boundary
(64 - fetch mod 64), each saturated at 4. The CQ stages compute the credit, the
free slots less the in-flight count, as ``size - 1 - infl - (tail - head)`` when
the tail is not behind the head and ``head - tail - 1 - infl`` otherwise, one
subtraction per stage. The grant is the minimum of the request and the three
saturated limits. The fetch pointer wraps to 0 when the grant reaches the ring
end exactly, which a claim never passes.

An entry address is the registered base plus a 4-bit page step (fetch bits 9:6
for an SQ entry, tail bits 9:8 for a CQ slot) followed by the offset within the
page. The 52-bit page increment is the widest add in the unit.

Operation results
-----------------

A queue operation checks its conditions in the order below and returns the first
that applies. A refused operation changes nothing.

=============  =================================================================
operation      results in order
=============  =================================================================
any            ``BAD_QID`` if the QID is above 32
SQ tail        ``NO_QUEUE`` (SQ not valid or deleting), ``DB_RANGE``,
               ``DB_SQ_PASS``, ``OK``
CQ head        ``NO_QUEUE``, ``DB_RANGE``, ``DB_CQ_PASS``, ``OK`` (clears blocked)
create SQ      ``Q_EXISTS``, ``BAD_SIZE`` (zero-based size not 1 to 1,023),
               ``NO_CQ``, ``OK``
create CQ      ``Q_EXISTS``, ``BAD_SIZE``, ``OK`` (phase 1, clears blocked)
delete SQ      ``NO_QUEUE`` (not valid or already deleting), ``OK``
delete CQ      ``NO_QUEUE``, ``CQ_IN_USE`` (any valid SQ, deleting included,
               maps to it), ``OK``
defer          ``NO_QUEUE`` (SQ not valid), ``NOT_OUT`` (in-flight count of its
               CQ is 0), ``OK`` (in-flight minus one, clears blocked)
other codes    ``NO_QUEUE``
=============  =================================================================

A delete SQ with an outstanding count of zero clears the valid flag at once and
pulses ``sq_del_done_valid``. Otherwise it sets ``sq_deleting``, which stops
claims and doorbells from then on, and the post that brings the count to zero
clears the SQ and pulses ``sq_del_done_valid``. A delete CQ leaves the CQ's
blocked flag as it is. The next create of that CQ clears it.

Claim and consume do not use result codes. A claim of an SQ that is not valid or
is deleting grants 0. A claim that finds no credit while entries are waiting sets
the CQ blocked, and the SQs of that CQ leave ``sq_ready`` until a head doorbell,
defer or create of the CQ. A consume of an SQ that is not valid writes nothing
and still answers.

A post reads the CQ tail, phase, vector and interrupt enable and the SQ head,
returns them, then advances the tail (the phase inverts at the wrap) and lowers
the in-flight count. A deferred post leaves the in-flight count alone and is
answered busy, with nothing changed, when the CQ has no credit. In both cases the
SQ outstanding count is lowered one cycle later. A post of an SQ that is not
valid answers busy.

Assumptions about the clients
-----------------------------

The store trusts its clients on these points. The bound checker asserts each one.

* A port has at most one request outstanding, and a request holds its payload
  until it is taken.
* Consume and post name a valid SQ. A non-deferred post has a command in flight
  on the CQ, so the CQ is never full at a post.
* No more than 255 commands are outstanding on one SQ or in flight on one CQ.
  The 128 tags of the tracker ensure it.
* ``ctl_clear`` comes only when no request is open. A request in progress when
  it comes gets no response.

Verification
------------

The checker ``rnv_qctx_checker`` holds assertions on request stability, one
request per port, responses only to open requests, one operation at a time, no
SRAM read of an invalid queue, the flag invariants (ready only for valid SQs that
are not deleting, deleting only when valid, valid SQs on valid CQs, blocked
copies equal to their CQ's flag) and, at every read of a CQ pointer word, that the
in-flight count does not exceed the free slots and that a non-deferred post finds
a free slot.

The testbench ``tb_qctx`` drives the four ports at random against a reference
model of the queues (six SQs on four CQs, sizes mostly 2 to 16 entries, some up to
1,024), predicts every response field and ``sq_del_done`` event, and compares
``sq_ready`` and ``sq_cqid_flat`` whenever the store has been quiet for three
cycles. Directed steps first cover credit blocking and its release by defer and
head doorbell, every invalid doorbell, every refusal, a delete SQ that finishes at
its last post, a recreated CQ that starts unblocked and claims cut at a 4 KiB
page. The random part then runs with a ``ctl_clear`` between two phases (queues
recreated over stale SRAM) and a reset in mid-traffic followed by a request in
the first cycle out of reset. The test fails if any result code, grant size or
listed case is never reached. Run it from the repository root with the unit's
file list ``dv/unit/qctx/tb.f`` and top ``tb_qctx``.
