Data mover streams
==================

``rnv_dma_h2m`` reads Write data from host memory and sends it to the media buffer
on ``m_axis_h2m``. ``rnv_dma_m2h`` takes Read data from ``s_axis_m2h`` and writes
it to host memory, and forwards media dones with their completion fence. Both move
a chunk (the part of a command's data inside one 4 KiB unit of the namespace) as
one packet, and both ask the PRP walker for the host segments of each chunk.
``rnv_dma_align`` is their shared dword shifter.

Each direction has one skid buffer (``rnv_skid``) at its stream port and one
256-bit hold register that keeps the previous beat for the realignment. M2H has
one more 256-bit stage, the W output register. No other 256-bit state exists.

Realignment
-----------

The host bytes of a chunk are segment 0 followed by segment 1. When segment 1
exists, segment 0 ends on a page boundary, so the bursts of a chunk form one
contiguous run of 32-byte host beats, and chunk byte k is byte ``k + rot`` of that
run, where ``rot = addr0[4:0]``. Every chunk starts at a multiple of 512 bytes of
command data, so ``rot`` is PRP1 bits 4:0 in every chunk of a command, although
segment 0 of a later chunk no longer starts at the PRP1 offset. PRP1 is dword
aligned, so ``rot`` is a multiple of 4 and one 9-way dword multiplexer serves every
case.

==========  =================================================  ========================
direction   output beat                                        beats per chunk of n
==========  =================================================  ========================
H2M         ``{host[b+1], host[b]} >> 8*rot``, or ``host[b]``   host n + 1 (rot > 0)
            when ``rot`` is 0                                  or n, stream n
M2H         ``{in[j], in[j-1]} << 8*rot``, upper half           stream n, host n + 1
                                                               (rot > 0) or n
==========  =================================================  ========================

Burst lengths come from the segment alone: a segment at offset ``a`` of its beat
with ``len`` bytes takes ``(a + len - 1) / 32 + 1`` beats. Both are computed in
the cycle the resolution arrives and registered.

H2M pipeline
------------

1. The ``h2m_cmd_valid`` pulse sets the Write's bit in a 128-bit pending vector.
   H2M never refuses a Write, and it needs no length, because the walker marks the
   last chunk.
2. When the chunk walker is free, a pick loads it with the Write whose done M2H
   holds (``m2h_held_valid``, when that Write is pending), else with the lowest
   pending tag above the last pick, else with the lowest pending tag. The shared
   ``rnv_rr_find`` searches the vector, and the result goes straight into the walk
   register. The pick is made in the cycle after the previous Write's last chunk
   resolved, or in the first cycle a Write is pending, and never while ``ctl_stop``
   is high. The pending bit is cleared from the walk register one cycle later.
3. The walker requests chunk 0, 1, and so on, one request at a time, and ends with
   the response that has ``h2m_res_rsp_last`` (or ``h2m_res_rsp_err``) set. It
   requests the next chunk as soon as the plan register is free, so resolution of
   chunk c + 1 overlaps the reads and data of chunk c.
4. The plan register holds one resolved chunk: both burst addresses and lengths,
   ``rot``, the chunk length in 512-byte sectors and the last-chunk flag. The
   chunk's first read is offered on ``data_ar_valid`` while a credit is held, the
   chunk queue has room and ``ctl_stop`` is low. The chunk starts when that read is
   accepted: the credit count drops by one and a record is pushed. The second read,
   if any, follows without a credit. Every input of ``data_ar_valid`` is a
   register, so no path runs from ``tready`` to the read port.
5. The chunk queue (``rnv_fifo``, 8 places) holds the started chunks in packet
   order. A record is pushed when a chunk starts and popped when the packet's last
   beat enters the skid buffer. A chunk has at most two reads, so the queue also
   keeps data reads to at most 16 outstanding.
6. R beats on ID 2 return in order and belong to the record at the head. The
   first beat of a chunk with ``rot`` > 0 only loads the hold register. Every other
   beat is joined with the hold register and pushed into the skid buffer.
   ``tlast`` is the last beat of the chunk's last read. ``data_r_ready`` is built
   from flops only (queue head, skid ready, filler state).
7. The chunk index in ``tuser[5:0]`` is counted at the output, because packets
   leave in start order and the walker finishes one Write before it picks the
   next. The count returns to 0 after a Write's last chunk.
8. ``h2m_open[tag]`` is set by the pulse and falls when the ``tlast`` beat of the
   Write's last chunk is accepted on ``m_axis_h2m``. It also shows the tag in the
   cycle of the pulse itself, so that a done the FTL offers at once is held.

=================  =====  ======================================================
record field       bits   use
=================  =====  ======================================================
tag                7      ``tid`` of the packet
``rot``            3      dword shift of the realignment
sectors            3      chunk length in 512-byte sectors, less one
last               1      last chunk of the Write, closes ``h2m_open``
two reads          1      the chunk has a segment 1
filler             1      the chunk has no reads (failed resolution)
=================  =====  ======================================================

Credits
~~~~~~~

A 6-bit counter holds the credits granted on ``h2m_credit`` and not yet used. It
rises in the cycle after each pulse and falls when a chunk starts, so a start
only uses a credit held before its own cycle. It never passes 32, because the FTL
has at most 32 outstanding. Only ``rst`` clears it. ``ctl_clear`` leaves it as it
is, because the credits stand for room that the FTL keeps across a controller
reset.

A read withdrawn by ``ctl_stop`` before it was accepted uses no credit and sends
no packet. Every chunk that started is sent as exactly one packet.

Rates
~~~~~

The FTL takes every beat with ``tready`` low for at most 16 cycles at a time, so
an R beat of ID 2 is never refused for longer, and fetch and list reads go on
behind it. The reads of later chunks are issued while earlier packets are still
being sent. The unit test measured, with 16 large Writes at sector offsets in
their first unit, every ready high, no errors and a credit granted whenever fewer
than 32 were outstanding (``make unit``, test ``dma_rate_s1``):

=====================  ================  ===============  ==========
host read latency      beats             cycles           beats per
(cycles)                                                  cycle
=====================  ================  ===============  ==========
1 to 4                 33,968            34,137           99%
1 to 60                32,512            32,707           99%
100 to 200             42,848            43,152           99%
=====================  ================  ===============  ==========

Up to 16 reads were outstanding at every latency. The remaining loss is the extra
host beat of each chunk with ``rot`` > 0 and the start and drain of the run.

Errors
~~~~~~

A read error response (any ``rresp`` other than OKAY) sets the chunk's error flag,
which goes out in ``tuser[6]`` with ``tlast``, and pulses ``h2m_err_valid`` once
for the chunk. The data still goes out. A resolution with ``h2m_res_rsp_err`` set
cannot occur for a Write the walker accepted. If it does, H2M waits for a credit
and room as for any chunk, sends that chunk as 128 beats of zero filler with
``tuser[6]`` set, pulses ``h2m_err_valid``, and ends the Write there. Reads of
later chunks wait while that filler goes out.

M2H pipeline
------------

Each first beat is checked at the port in the cycle it is accepted. It is dropped
when its tag is not at the FTL, or when a done of the same tag is accepted in that
cycle, in which case the packet counts as arriving after the done. The decision
travels with the beat through the skid buffer as a drop bit.

================  ==========================================================
state             action
================  ==========================================================
``ST_IDLE``       the first beat of a packet is at the skid output
``ST_RESOLVE``    resolution of (``tid``, ``tuser``) requested, beat waits
``ST_STREAM``     AW for segment 0, then segment 1, W beats as data arrives
``ST_DROP``       beats are taken and discarded up to ``tlast``
================  ==========================================================

A first beat with its drop bit set goes from ``ST_IDLE`` straight to ``ST_DROP``,
with no resolution request, address or data. In ``ST_STREAM`` the W generator
counts host beats ``j`` across both bursts. Host beat ``j`` takes stream beat
``j`` while stream beats are expected, and only after the AW of its burst was
accepted. The strobe has the lanes at or above ``rot`` when a stream beat was taken
and the lanes below ``rot`` when the previous host beat took one. That gives the
partial first and last beats, and zero strobes once the stream has ended.

=========================  ================================================  =========  =========
packet                     outcome                                           error bit  event
=========================  ================================================  =========  =========
exact                      both bursts written                               no         no
``tlast`` early            received bytes written, rest of the bursts zero   yes        yes
                           strobe
``tlast`` late             bursts written, beats past the chunk dropped      yes        yes
chunk out of range         no AW, packet dropped                             yes        yes
tag of a Write             no AW, packet dropped (resolution error)          yes        yes
tag not at the FTL         no resolution, no AW, packet dropped              no         yes
=========================  ================================================  =========  =========

A chunk is out of range when it starts at or past the end of the command's data,
so every packet of a tag without data (a Flush) is dropped this way. The error bit
is ``ftl_err_valid`` with ``ftl_err_tag``, which sets the tag's error bit in the
tracker, and the event is ``ftl_evt_valid`` with ``ftl_evt_tag``, which goes to
the event log. Each pulses at most once per packet. Back-to-back 4 KiB packets
reach about 93% of a beat per cycle (3,072 W beats in 3,305 cycles in the unit
test), because resolution of a packet starts only when its first beat reaches the
skid output.

Media done
----------

A 128-bit vector holds the tags at the FTL. A ``media_acc_valid`` pulse sets its
tag's bit from the next cycle, an accepted done clears it, and ``ctl_clear`` clears
every bit. When an accept and a done of one tag meet in a cycle, the bit is set.

A done is taken only when its tag is not open in H2M and no packet of its tag is
open at the port (first beat accepted, ``tlast`` not yet). Both checks are
registered: ``s_media_done_ready`` in a cycle depends on the state after the
previous cycle, which avoids a path from the done port to its own ready. A new
done waits at least one cycle for that reason. While a done waits only for
``h2m_open``, ``m2h_held_valid`` and ``m2h_held_tag`` (registered) name it, and H2M
starts that Write next.

A done whose tag is not at the FTL is taken and dropped. Its event waits in a
one-entry register and goes out in the first cycle with no packet event, so a
packet fault and a done fault in one cycle are both logged, the packet's first.
The done port stays closed while that register is full.

The fence must cover every beat taken on ``s_axis_m2h`` before the done. Two 4-bit
counters follow beats taken at the port and beats that have left the skid buffer
(written behind an accepted AW or dropped). A taken done records the port count
as its mark and is forwarded once the second counter reaches the mark, with
``done_fence`` equal to ``wr_issue_count`` at that cycle. Beats leave the skid
only after their AW was accepted at least one cycle earlier, so the write unit's
count already includes them. When nothing is uncovered and the output register is
free, the done goes straight to ``done_*``; otherwise it waits in a one-entry hold
register, and ``s_media_done_ready`` is low while that register is full. Because
a done also waits for the packet of its tag open at the port, the mark covers
every beat of that packet.

A done also waits while the packet in progress has its first burst's address
issued and not its second. The last stream beat leaves the skid in the first burst,
but its upper bytes (or, after an early ``tlast``, the zero-strobe rest of the
packet) still go out in the second burst, so the beat count alone would let the
fence miss that write.

Controller reset
----------------

===========  ===================================================================
unit         while ``ctl_stop`` is high
===========  ===================================================================
H2M          No Write is picked, and no resolution request or chunk is started.
             A first read not yet accepted is withdrawn and keeps its credit.
             Every started chunk is still sent. Reads already accepted deliver
             their data, and a chunk whose second read was withdrawn is finished
             with zero filler after its first read, with ``tuser[6]`` set.
M2H          no new AW (``m2h_aw_valid`` is withdrawn); an issued burst finishes
             with data if it comes and zero strobes after ``tlast``; a second
             burst without AW is given up; packets without AW are dropped; dones
             are taken and discarded; nothing is reported on ``ftl_err_*`` or
             ``ftl_evt_*``
===========  ===================================================================

The first filler beat of a chunk cut this way joins the hold register with zero,
so it still carries the bytes of the last host beat that was read. The packet has
the chunk's full beat count. A chunk that ends with all its data is not flagged.
A withdrawn second read stays in the plan register until ``ctl_clear``, which
always comes before ``ctl_stop`` falls.

``h2m_idle`` is high with no started chunk left to send (chunk queue empty), an
empty skid and no resolution outstanding. Pending Writes and a chunk waiting in the
plan register do not count. ``m2h_idle`` is high with no packet in progress, an
empty skid, no packet open at the port and an empty W register. ``ctl_clear``
returns both units to their state after reset, which clears the pending vector,
``h2m_open`` and the tags at the FTL, except the H2M credit count.

The withdrawn ``data_ar_valid`` and ``m2h_aw_valid`` are the only exceptions to
the handshake rule. Both AXI units hold new addresses during ``ctl_stop`` anyway.

State
-----

=============================  ======  ==============================================
register                       flops   use
=============================  ======  ==============================================
H2M pending vector             128     Writes pulsed and not yet picked
H2M last pick                  7       round-robin pointer
H2M chunk queue                8 x 16  started chunks in packet order
H2M credits                    6       credits granted and not yet used
H2M chunk index                6       index of the chunk at the queue head
M2H tags at the FTL            128     set by the accept, cleared by the done
M2H port packet tag, drop bit  7, 2    packet open at the port, drop bit in the skid
M2H held Write, done event     8, 8    ``m2h_held_*``, a done fault waiting to be logged
=============================  ======  ==============================================

The credit rework changed the flops of H2M as follows:

===========================================  =====  ===============================================
change                                       flops  reason
===========================================  =====  ===============================================
chunk queue of 8 records of 16 bits, with    +139   reads of up to 8 chunks outstanding, with
pointers, count and ready                           only what the output needs in each record
two-place read queue of 27-bit records       -59    replaced by the chunk queue
credit counter                               +6     credits 0 to 32
output chunk index                           +6     the index is counted at the output, not
                                                    stored in each record
packet tag, chunk, beat count and last flag  -21    the head record stays in the queue until the
                                                    packet ends, so filler reads it there
plan chunk index, start flag                 -6     the index is counted at the output, and the
                                                    start is the first read's handshake
plan beat count replaced by sector count     -5     chunks are whole 512-byte sectors
output beat count from 8 to 7 bits           -1     a chunk has at most 128 beats
filler hold flag                             +1     the first filler beat of a cut chunk keeps its
                                                    read bytes
walk chunk index from 5 to 6 bits            +1     up to 33 chunks
skid chunk field from 5 to 6 bits            +2     up to 33 chunks (two skid stages)
===========================================  =====  ===============================================

That is 63 flops more by design. In M2H only the chunk field of the input skid
buffer grows from 5 to 6 bits (2 flops). A generic open-tool synthesis of each unit
alone counts 1,394 flops in ``rnv_dma_h2m`` (1,335 for release 1.0) and 1,450 in
``rnv_dma_m2h`` (1,455 for release 1.0). The M2H RTL is unchanged apart from the
field width, so its small drop comes from the synthesis. ``make synth`` gives the
count of the whole block against the 11,000 budget.

Checkers
--------

``rnv_dma_h2m_checker`` and ``rnv_dma_m2h_checker`` are bound to the units. They
check stream, request, AR, AW, W and done stability, reads and bursts inside one
page, W beat count against ``awlen``, strobes inside the segment, and the idle
reports. For H2M they also check that every pending Write is open, that a pulse
names a closed tag, that each pulse starts one walk and a held Write is picked
first, that requests follow the started Write's chunks in order, and that
resolutions give whole sectors of at most 4 KiB. The H2M checker keeps its own
credit count and list of resolved chunks. It checks that reads follow the resolved
chunks in order, that at most 16 are outstanding, that a chunk starts only with a
credit held before its cycle and never during ``ctl_stop``, that its count equals
the unit's, that the FTL never has more than 32 outstanding, that each started
chunk becomes exactly one packet and nothing else does, that none is unsent at
``ctl_clear`` or when idle is reported, and each packet's tag, chunk and length
against its resolution. For M2H they keep their own vector of tags at the FTL and
the drop decision of each packet, and check that no resolution, address or data
follows a dropped packet, that no done is taken while a packet of its tag is open
at the port, that only dones of tags at the FTL are forwarded, that the error bit
comes only for a packet at the FTL and at most once, that every error is also
logged, that nothing is reported while ``ctl_stop`` is high, and ``m2h_held_*``.

Unit test
---------

``dv/unit/dma/tb.f`` runs both benches in one testbench, ``tb_dma``. A run takes
about 35 seconds.

The H2M bench pulses Writes in batches and follows the walker's pick with its own
model of the pending vector and the round-robin rule. It plays the PRP walker's
resolutions under the chunk rule of the specification (sector offsets 0 to 7 in
the first unit, lengths from 512 bytes to 128 KiB, commands of 33 chunks, injected
resolution errors), a host memory with random latency, ready and error responses,
and a media buffer. The media buffer grants credits at a random rate, never more
than 32 outstanding, and now and then none for up to 3,000 cycles, and it holds
``tready`` low for at most 16 cycles at a time. The bench checks every stream byte
(zero where a read was never issued), the flag, chunk index and length of every
packet, that every packet had a credit, every read, ``h2m_open`` in every cycle,
the error pulses, and that no read beat waits longer than 20 cycles outside a
filler chunk. It names pending Writes on ``m2h_held_*`` now and then.

Its controller resets come at random points, with a chunk's first read offered
and held back for 0 to 3 cycles (the read is withdrawn, uses no credit and sends
no packet), and with a second read held back (the chunk is finished with filler).
After each stop it checks that every started chunk was sent, that the unit holds
as many credits as the media buffer counts, and, with a Write and a credit in the
first cycle after ``ctl_clear`` and no more credits granted, that exactly that many
packets follow. Reset input comes in mid-transfer, followed by a Write and a
credit in the first cycle after it, and exactly one packet must follow.

The M2H bench has a behavioural resolver under the same chunk rule, media accept
pulses, its own vector of tags at the FTL, a media source that sends chunks in
shuffled order with early, late and misplaced packets, packets of Flush tags,
packets and dones of tags not at the FTL, packets of Writes and dones inside their
own packet, and a write unit model that counts writes (with random writes of other
sources) and checks every strobed byte, every burst length, every fence and the
error and event counts of every tag. Directed cases meet a done with the first beat
of its tag, a done fault with a packet fault, a Write's accept with its done in the
next cycle, a done with the accept of its tag, and packets and a done after a tag's
done. It runs controller resets at chosen points, and reset input in mid-transfer
followed by an accept and a beat in the first cycle after reset.
