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

1. The write queue (4 places) takes ``h2m_cmd`` and sets ``h2m_open[tag]``.
2. The chunk walker holds one Write (tag, bytes left, chunk index) and requests the
   resolution of its next chunk whenever no request is outstanding and the plan
   register is empty. Resolution of chunk c + 1 therefore overlaps the reads and
   the stream of chunk c.
3. The plan register holds one resolved chunk. It issues AR for segment 0 and then
   for segment 1 on ``data_ar_*``, each time pushing a read record into the read
   queue.
4. The read queue (16 places) holds one record per outstanding read: tag, chunk,
   beats of the chunk, ``rot``, first read of the chunk, last read of the chunk,
   last chunk of the Write, and a filler marker. A full queue stops AR, which
   enforces the 16-read limit.
5. R beats are matched with the head record. The first beat of a chunk with
   ``rot`` > 0 only loads the hold register. Every other beat is joined with the
   hold register and pushed into the skid buffer. ``tlast`` is the last beat of the
   last read of the chunk. ``data_r_ready`` is built from flops only (queue head,
   skid ready, stop state).
6. ``h2m_open[tag]`` falls when the ``tlast`` beat of the last chunk is accepted on
   ``m_axis_h2m``.

``h2m_open`` also shows the tag of a Write that is being offered on
``h2m_cmd_valid`` and not yet taken. The PRP walker raises ``h2m_cmd_valid`` the
cycle after the media accepts the command, so a done that the media returns at
once for that Write is already held by M2H.

A read error response (any ``rresp`` other than OKAY) sets the chunk's error flag,
which goes out in ``tuser[5]`` with ``tlast``, and pulses ``h2m_err_valid`` once
for the chunk. The data still goes out. A resolution with ``*_res_rsp_err`` set
cannot occur for a Write the walker accepted; if it does, H2M sends the chunk as
zero filler with ``tuser[5]`` set and pulses ``h2m_err_valid``.

At full rate H2M sends one beat per cycle, less one cycle per chunk when
``rot`` > 0. The unit test measured 39,328 beats in 39,535 cycles with host
latency up to 60 cycles.

M2H pipeline
------------

================  ==========================================================
state             action
================  ==========================================================
``ST_IDLE``       the first beat of a packet is at the skid output
``ST_RESOLVE``    resolution of (``tid``, ``tuser``) requested, beat waits
``ST_STREAM``     AW for segment 0, then segment 1, W beats as data arrives
``ST_DROP``       beats are taken and discarded up to ``tlast``
================  ==========================================================

In ``ST_STREAM`` the W generator counts host beats ``j`` across both bursts. Host
beat ``j`` takes stream beat ``j`` while stream beats are expected, and only after
the AW of its burst was accepted. The strobe has the lanes at or above ``rot``
when a stream beat was taken and the lanes below ``rot`` when the previous host
beat took one. That gives the partial first and last beats, and zero strobes once
the stream has ended.

=====================  ==================================================  =============
packet                 outcome                                             FTL error
=====================  ==================================================  =============
exact                  both bursts written                                 no
``tlast`` early        received bytes written, rest of the bursts zero     yes
                       strobe
``tlast`` late         bursts written, beats past the chunk dropped        yes
chunk out of range     no AW, packet dropped                               yes
=====================  ==================================================  =============

``ftl_err_valid`` pulses once per packet. Back-to-back 4 KiB packets reach about
93% of a beat per cycle (3,093 W beats in 3,326 cycles in the unit test), because
resolution of a packet starts only when its first beat reaches the skid output.

Media done
----------

A done is taken only when its tag is not open in H2M. The check is registered:
``s_media_done_ready`` in a cycle depends on ``h2m_open`` of the offered tag one
cycle earlier, which avoids a path from the done port to its own ready. A new done
waits at least one cycle for that reason.

The fence must cover every beat taken on ``s_axis_m2h`` before the done. Two 4-bit
counters follow beats taken at the port and beats that have left the skid buffer
(written behind an accepted AW or dropped). A taken done records the port count
as its mark and is forwarded once the second counter reaches the mark, with
``done_fence`` equal to ``wr_issue_count`` at that cycle. Beats leave the skid
only after their AW was accepted at least one cycle earlier, so the write unit's
count already includes them. When nothing is uncovered and the output register is
free, the done goes straight to ``done_*``; otherwise it waits in a one-entry hold
register, and ``s_media_done_ready`` is low while that register is full.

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
H2M          no new resolution request or AR (``data_ar_valid`` is withdrawn);
             the open packet finishes with the data of reads already issued,
             then zero filler with ``tuser[5]`` set; no new packet starts; every
             later R beat is taken and discarded
M2H          no new AW (``m2h_aw_valid`` is withdrawn); an issued burst finishes
             with data if it comes and zero strobes after ``tlast``; a second
             burst without AW is given up; packets without AW are dropped; dones
             are taken and discarded
===========  ===================================================================

``h2m_idle`` is high with no read outstanding, no packet open, an empty skid and
no resolution outstanding. ``m2h_idle`` is high with no packet in progress, an
empty skid, no packet open at the port and an empty W register. ``ctl_clear``
returns both units to their state after reset and clears ``h2m_open``.

The withdrawn ``data_ar_valid`` and ``m2h_aw_valid`` are the only exceptions to
the handshake rule. Both AXI units hold new addresses during ``ctl_stop`` anyway.

Checkers
--------

``rnv_dma_h2m_checker`` and ``rnv_dma_m2h_checker`` are bound to the units. They
check stream, request, AR, AW, W and done stability, reads and bursts inside one
page, at most 16 reads outstanding, chunk order and packet length against the
Write length, ``h2m_open`` set and clear pairing, W beat count against ``awlen``,
strobes inside the segment, no done taken or forwarded for an open Write, and the
idle reports.

Unit test
---------

``dv/unit/dma/tb.f`` runs both benches in one testbench, ``tb_dma``. The H2M bench
has a behavioural resolver, a host memory with random latency, ready and error
responses, and checks every stream byte. The M2H bench has a behavioural resolver,
a media source that sends chunks in shuffled order with early, late and misplaced
packets, and a write unit model that counts writes (with random writes of other
sources) and checks every strobed byte, every burst length and every fence. Both
run controller resets at chosen points and reset input in mid-transfer followed by
an access in the first cycle after reset. A run takes about 20 seconds.
