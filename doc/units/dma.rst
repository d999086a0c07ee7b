Data mover streams
==================

``rnv_dma_h2m`` reads Write data from host memory and sends it to the media buffer
on ``m_axis_h2m``. ``rnv_dma_m2h`` takes Read data from ``s_axis_m2h`` and writes
it to host memory, and forwards media dones with their completion fence. Both move
a chunk (4 KiB of command data, the last one shorter) as one packet, and both ask
the PRP walker for the host segments of each chunk. ``rnv_dma_align`` is their
shared dword shifter.

Each direction has one skid buffer (``rnv_skid``) at its stream port and one
256-bit hold register that keeps the previous beat for the realignment. M2H has
one more 256-bit stage, the W output register. No other 256-bit state exists.

Realignment
-----------

The host bytes of a chunk are segment 0 followed by segment 1. Segment 0 starts
at ``addr0``, which has the PRP1 offset in every chunk of a command, and when
segment 1 exists segment 0 ends on a page boundary. The bursts of a chunk therefore
form one contiguous run of 32-byte host beats, and chunk byte k is byte
``k + rot`` of that run, where ``rot = addr0[4:0]``. PRP1 is dword aligned, so
``rot`` is a multiple of 4 and one 9-way dword multiplexer serves every case.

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
   chunk c + 1 overlaps the data of chunk c.
4. The plan register holds one resolved chunk, with ``len0 + len1`` as its byte
   count. The chunk starts only when no chunk of H2M is started and unsent (no
   read outstanding, no packet open, no filler) and the media buffer shows
   ``tready`` high with ``tvalid`` low. The start is decided in that cycle and
   ``data_ar_valid`` rises in the next, so no path runs from ``tready`` to the read
   port. The plan then issues AR for segment 0 and segment 1, pushing a read record
   for each.
5. The read queue (2 places) holds one record per outstanding read: tag, chunk,
   beats of the chunk, ``rot``, first and last read of the chunk, last chunk of the
   Write, and a filler marker. With one chunk at a time, at most two reads are
   outstanding.
6. R beats are matched with the head record. The first beat of a chunk with
   ``rot`` > 0 only loads the hold register. Every other beat is joined with the
   hold register and pushed into the skid buffer. ``tlast`` is the last beat of the
   last read of the chunk. ``data_r_ready`` is built from flops only (queue head,
   skid ready, stop state).
7. ``h2m_open[tag]`` is set by the pulse and falls when the ``tlast`` beat of the
   Write's last chunk is accepted on ``m_axis_h2m``. It also shows the tag in the
   cycle of the pulse itself, so that a done the FTL offers at once is held.

Because the media buffer must take a started packet with ``tready`` low for at most
16 cycles at a time, an R beat of ID 2 is never refused for longer, and fetch and
list reads go on behind it. The cost is that the reads of one chunk wait for the
previous packet to leave, so Write bandwidth falls with host read latency. The
next chunk's first read is issued two cycles after the previous packet's last beat
is accepted. The unit test measured, with 16 large Writes, every ready high and no
errors:

=====================  ================  ===============  ==========
host read latency      beats             cycles           beats per
(cycles)                                                  cycle
=====================  ================  ===============  ==========
1 to 4                 35,456            37,228           95%
1 to 60                41,088            53,524           76%
100 to 200             28,896            65,546           44%
=====================  ================  ===============  ==========

A read error response (any ``rresp`` other than OKAY) sets the chunk's error flag,
which goes out in ``tuser[5]`` with ``tlast``, and pulses ``h2m_err_valid`` once
for the chunk. The data still goes out. A resolution with ``h2m_res_rsp_err`` set
cannot occur for a Write the walker accepted. If it does, H2M sends that chunk as
128 beats of zero filler with ``tuser[5]`` set, pulses ``h2m_err_valid``, and ends
the Write there.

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

The error bit is ``ftl_err_valid`` with ``ftl_err_tag``, which sets the tag's error
bit in the tracker, and the event is ``ftl_evt_valid`` with ``ftl_evt_tag``, which
goes to the event log. Each pulses at most once per packet. Back-to-back 4 KiB
packets reach about 92% of a beat per cycle (3,073 W beats in 3,323 cycles in the
unit test), because resolution of a packet starts only when its first beat reaches
the skid output.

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
H2M          no Write is picked and no chunk, resolution request or AR is started
             (``data_ar_valid`` is withdrawn); the open packet finishes with the
             data of reads already issued, then zero filler with ``tuser[5]``
             set; every later R beat is taken and discarded
M2H          no new AW (``m2h_aw_valid`` is withdrawn); an issued burst finishes
             with data if it comes and zero strobes after ``tlast``; a second
             burst without AW is given up; packets without AW are dropped; dones
             are taken and discarded; nothing is reported on ``ftl_err_*`` or
             ``ftl_evt_*``
===========  ===================================================================

``h2m_idle`` is high with no read outstanding, no packet open, an empty skid and
no resolution outstanding. Pending Writes do not count. ``m2h_idle`` is high with
no packet in progress, an empty skid, no packet open at the port and an empty W
register. ``ctl_clear`` returns both units to their state after reset, which
clears the pending vector, ``h2m_open`` and the tags at the FTL.

The withdrawn ``data_ar_valid`` and ``m2h_aw_valid`` are the only exceptions to
the handshake rule. Both AXI units hold new addresses during ``ctl_stop`` anyway.

State
-----

=============================  =====  ==============================================
register                       flops  use
=============================  =====  ==============================================
H2M pending vector             128    Writes pulsed and not yet picked
H2M last pick                  7      round-robin pointer
H2M read queue                 2 x 27 read records, one chunk at a time
M2H tags at the FTL            128    set by the accept, cleared by the done
M2H port packet tag, drop bit  7, 2   packet open at the port, drop bit in the skid
M2H held Write, done event     8, 8   ``m2h_held_*``, a done fault waiting to be logged
=============================  =====  ==============================================

A generic synthesis of each unit alone counts 1,329 flops in ``rnv_dma_h2m`` and
1,432 in ``rnv_dma_m2h``.

Checkers
--------

``rnv_dma_h2m_checker`` and ``rnv_dma_m2h_checker`` are bound to the units. They
check stream, request, AR, AW, W and done stability, reads and bursts inside one
page, at most two reads outstanding, W beat count against ``awlen``, strobes inside
the segment, and the idle reports. For H2M they also check that every pending
Write is open, that a pulse names a closed tag, that each pulse starts one walk
and a held Write is picked first, that requests follow the started Write's chunks
in order, that a chunk starts only with none unsent and after ``tready`` was shown
with ``tvalid`` low, and each packet's tag, chunk and length against its
resolution. For M2H they keep their own vector of tags at the FTL and the drop
decision of each packet, and check that no resolution, address or data follows a
dropped packet, that no done is taken while a packet of its tag is open at the
port, that only dones of tags at the FTL are forwarded, that the error bit comes
only for a packet at the FTL and at most once, that every error is also logged,
that nothing is reported while ``ctl_stop`` is high, and ``m2h_held_*``.

Unit test
---------

``dv/unit/dma/tb.f`` runs both benches in one testbench, ``tb_dma``. A run takes
about 45 seconds.

The H2M bench pulses Writes in batches and follows the walker's pick with its own
model of the pending vector and the round-robin rule. It plays the PRP walker's
resolutions (with ``h2m_res_rsp_last`` and injected resolution errors), a host
memory with random latency, ready and error responses, and a media buffer that
owes a packet once it has shown ``tready`` with ``tvalid`` low and may hold
``tready`` low for hundreds of cycles between packets. It names pending Writes on
``m2h_held_*`` now and then, checks every stream byte, every read, ``h2m_open`` in
every cycle, the error pulses, and that no read beat waits longer than 20 cycles.

The M2H bench has a behavioural resolver, media accept pulses, its own vector of
tags at the FTL, a media source that sends chunks in shuffled order with early,
late and misplaced packets, packets and dones of tags not at the FTL, packets of
Writes and dones inside their own packet, and a write unit model that counts
writes (with random writes of other sources) and checks every strobed byte, every
burst length, every fence and the error and event counts of every tag. Directed
cases meet a done with the first beat of its tag, a done fault with a packet fault,
a Write's accept with its done in the next cycle, a done with the accept of its
tag, and packets and a done after a tag's done.

Both benches run controller resets at chosen points, with Writes pending in H2M,
and reset input in mid-transfer followed by an accept, a pulse and a beat in the
first cycle after reset.
