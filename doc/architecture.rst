Microarchitecture
=================

Rottnest-NVMe is built from eight units around one queue context store. All units
run on ``clk`` and share one synchronous, active-high reset ``rst``. The top level
``rnv_top`` only wires units together, every connection by name.

.. code-block:: text

                 s_bar0 (host MMIO)     s_fw (firmware)
                        |                     |
                 +------v---------------------v------+        fw_irq
                 |  rnv_regs: BAR0, firmware regs,   |------------------>
                 |  doorbell queue, ctrl sequencing  |
                 +--+-----------+-------------+------+
                    | qop       | mailbox,    | MSI-X window
                    v           | fw posts    v
              +-----------+     |        +---------+
              | rnv_qctx  |     |        | rnv_irq |--msg--+
              | (SRAM)    |     |        +---------+       |
              +-----------+     |             ^ irq_evt    |
               ^ claim   ^ post |             |            |
               | consume |      v             |            |
       +-------------+   | +-------------+   +-------+     |
       | rnv_sq_fetch|-->| | rnv_tracker |-->|rnv_cpl|-cq--+
       +-------------+   | | cmd store,  |   +-------+     |
             | AR id 0   | | tag table   |                 |
             |           | +-------------+                 |
             |           |    | disp  ^ done (fenced)      |
             |           |    v       |                    v
             |           | +-------+  +-------------+  +----------+
             |           | |rnv_prp|  | rnv_dma_m2h |->|rnv_axi_wr|--> m_axi AW/W/B
             |           | | pool  |  +-------------+  +----------+
             |           | +-------+        ^ s_axis_m2h, s_media_done
             |           |   |   | m_media_cmd
             |           |   |   v
             |           |   | +-------------+
             |           |   | | rnv_dma_h2m |--> m_axis_h2m
             |           |   | +-------------+
             v           |   v AR id 1   | AR id 2
           +----------------------------------+
           |           rnv_axi_rd             |--> m_axi AR/R
           +----------------------------------+

Units
-----

=====================  ===============================  ==========================================
unit                   modules                          memories
=====================  ===============================  ==========================================
Registers, doorbells   ``rnv_regs`` and its parts       none (doorbell queue, event log in flops)
Queue context store    ``rnv_qctx``                     queue context, 256 x 64 single port
SQ arbiter and fetch   ``rnv_sq_fetch``                 none
Command tracker        ``rnv_tracker``                  command store 256 x 256 single port,
                                                        tag table 128 x 64 1R1W with write mask
PRP walker             ``rnv_prp``                      PRP list pool 256 x 64 single port
Data mover             ``rnv_dma_h2m``, ``rnv_dma_m2h``,
                       ``rnv_axi_rd``, ``rnv_axi_wr``   none
Completion engine      ``rnv_cpl``                      none
Interrupt unit         ``rnv_irq``                      MSI-X table 256 x 32 single port
=====================  ===============================  ==========================================

Shared pieces in ``rtl/common``: ``rnv_ram_sp`` and ``rnv_ram_1r1w`` (memory
wrappers), ``rnv_fifo`` (synchronous FIFO), ``rnv_skid`` (skid buffer),
``rnv_rr_arb`` (round-robin arbiter), ``rnv_find`` (lowest set bit of a vector, as a
binary tree) and ``rnv_rr_find`` (the lowest set bit above the last pick, else the
lowest, which the mailbox, the dispatch pick and H2M share).

Internal interface rules
------------------------

Every internal interface uses one of three forms.

* Handshake (``*_valid`` and ``*_ready``): a transfer happens in a cycle where both
  are high. Once valid is high it stays high, with its payload unchanged, until the
  transfer.
* Request and response (``*_req_*`` or a plain operation port, then ``*_rsp_valid``):
  the request is a handshake; the response is a one-cycle pulse with no
  backpressure, which the requester must take. A client has at most one request
  outstanding on a port, so responses need no identifier.
* Pulse (``*_valid`` without ``*_ready``): one cycle, no backpressure; the receiver
  takes every pulse.

No output of a unit depends combinationally on an input handshake of another
unit through more than one level of simple gating, and every valid and ready output
is low while ``rst`` is high.

``ctl_stop`` (level) stops new work during a controller reset: the tracker
dispatches nothing, the PRP walker starts no media command or list read, H2M starts
no new chunk and sends every started one (finishing a chunk whose second read was
withdrawn with filler beats flagged as errors), M2H issues no new write and sinks
incoming beats and dones, and both AXI units hold new AR and AW while finishing
started bursts. ``ctl_clear`` is a one-cycle pulse, given only while ``ctl_stop`` is
high and every unit reports idle; every unit then returns its control state (valid
bits, tags, counters, FIFOs, pending bits) to the value after reset. Memory
contents, configuration and the H2M credit count are kept.

Interfaces between units
------------------------

Queue operations (``qop``, registers to store)
    ``qop_code`` selects one of the ``RNV_QOP_*`` operations on queue ``qop_qid``.
    ``qop_value`` is the doorbell value, or the zero-based queue size for a create.
    ``qop_base`` is host address bits 63:12 of the ring. ``qop_cqid`` is the CQ of a
    new SQ; ``qop_vector`` and ``qop_ien`` belong to a new CQ. The response carries
    one ``RNV_QRES_*`` code. For ``RNV_QOP_DEFER``, ``qop_qid`` is the SQ of the
    deferred command.

Claim (fetch to store)
    Request ``claim_sqid`` and ``claim_count`` (1 to 4). The response gives the
    granted count ``claim_rsp_count`` (0 to 4) and ``claim_rsp_addr``, the host
    address of the first granted entry. The grant is the smallest of the request,
    the entries up to the tail, the entries up to the ring end, the entries up to
    the 4 KiB boundary, and the CQ's free slots less its in-flight count. A claim
    on an SQ that is not valid, or is deleting, grants 0.

Consume (fetch to store)
    Advances the SQ head by ``consume_count`` entries. Issued once every beat of
    the read has returned. The response pulse says that the head is written.

Post (completion engine to store)
    ``post_sqid`` names the SQ; the store finds its CQ. The response gives the slot
    address, the phase tag to write, SQHD, the CQ's vector and interrupt enable.
    ``post_deferred`` marks the post of a deferred command, which takes a slot
    only if one is free beyond the in-flight count and otherwise returns
    ``post_rsp_busy`` with no state changed.

Store state flops
    ``sq_ready[q]`` is high when SQ q is valid, not deleting, has entries between
    its fetch pointer and tail, and its CQ is not credit-blocked.
    ``sq_cqid_flat[q*6 +: 6]`` is the CQ of SQ q.

Tag reservation (fetch to tracker)
    ``rsv_avail`` (0 to 4) is the number of entries that can be reserved now, each
    with a free tag and a dispatch-queue place, net of earlier reservations; it
    reflects every earlier ``rsv``/``unrsv`` pulse from the next cycle on.
    ``rsv_valid`` reserves ``rsv_count`` (at most ``rsv_avail``) before a claim;
    ``unrsv_valid`` returns ``unrsv_count`` reservations that the claim did not grant.
    ``rsv_avail_io`` is the same count for an I/O SQ: four less, floored at 0, while
    any media command waits in the tracker's dispatch state. The fetch unit uses it
    for every SQ but the admin SQ, and skips I/O SQs while it is 0.
    Each entry delivered by ``fbeat`` turns one reservation into a busy tag.

Fetched entries (fetch to tracker)
    ``fbeat_valid`` pulses once per 256-bit beat: ``fbeat_half`` 0 for bytes 0-31 of
    an entry, 1 for bytes 32-63, with the entry's ``fbeat_sqid``. ``fbeat_drop`` on
    the second half discards the entry (a read error on either half): its tag is
    freed and it is never dispatched. ``cons_done_valid`` pulses after the store
    performed a consume; ``cons_done_count`` is the number of non-dropped entries of
    that read. The tracker dispatches an entry only after the ``cons_done`` that
    covers it, so SQHD always covers a command before it can complete.

Dispatch (tracker to PRP walker)
    Media commands (opcode 0x00, 0x01 or 0x02 from an I/O SQ), by tag, in no set
    order. ``disp_class`` is the class the tracker gave the command: 0 plain,
    1 short list, 2 long list. The tracker classes each kept entry from its
    opcode, PRP1 bits 11:0, NLB and ``cfg_lbads``, with the walker's rule: a Read or
    Write of at most 128 KiB (the full ``(NLB + 1) << cfg_lbads``, not truncated)
    spanning 3 or 4 pages is a short list (2 or 3 entries, kept in the command
    store), 5 pages or more a long list (kept in a pool slot), anything else plain.
    The walker rejects a command whose class at check differs with Invalid Field
    (only a change of ``cfg_lbads`` in flight can cause it). The tracker raises
    ``disp_valid`` only from an empty output register. It holds one list credit,
    taken when it loads a listed command and returned by ``prp_list_done``, and
    loads a listed command only with the credit, a long list only while
    ``prp_slot_free`` is also high, and a long Write only while
    ``prp_write_slot_ok`` is high as well. Every other command goes to the firmware
    mailbox.

List path state (PRP walker to tracker)
    ``prp_list_done`` pulses once for every command accepted with a list class,
    when it has left the walker (issued, or rejected by the check or the list
    walk). ``prp_slot_free`` (registered) is high when a pool slot is free.
    ``prp_write_slot_ok`` (registered) is high when a slot is free and Writes hold
    fewer than four slots. The credit keeps at most one listed command in the
    walker, and slots are only taken by that command, so a slot seen free when the
    tracker loads a long list is still free when the walker allocates it.

Command store access (PRP walker or registers to tracker)
    ``*_cmd_req_addr`` is ``{tag, half}``; a read's response is that 256-bit word.
    The walker's port also writes one 64-bit lane (``prp_cmd_req_write``,
    ``prp_cmd_req_lane``, ``prp_cmd_req_wdata``); the tracker reads the word into
    its response register, replaces the lane and writes the word back, because the
    store macro has no write mask. From that read until the write-back the store
    serves no other read, so the response register keeps the word. A write answers
    with a response pulse once the word is written. Fetch beats keep absolute
    priority on the store, and never address a busy tag's words. Every request the
    tracker has accepted on the store, the tag table or the mailbox lookup is
    served and answered, also across ``ctl_clear``.

Short lists in the command store
    A list of 2 or 3 entries is written over fields that a media command no longer
    needs once checked: entry 0 over PRP2 (word 1, lane 0), entries 1 and 2 over
    command dwords 2 to 5 (word 0, lanes 1 and 2). So for every command without a
    pool slot, page 1 is word 1 lane 0 (PRP2 for a two-page command), page 2 word 0
    lane 1 and page 3 word 0 lane 2. CDW10 to CDW15, read again at issue, are not
    touched.

Tag table (PRP walker to tracker)
    ``ttw`` writes the byte length, the unit offset, the PRP slot and the Write
    flag of a tag, and ``ttr`` reads them back. The unit offset is the number of
    512-byte sectors of the first 4 KiB unit before SLBA, taken when the command
    is checked, with the LBADS that sized it.

Rejection (PRP walker to tracker)
    The walker's rejection register is fed by the check stage and the list path
    directly, round robin, so a rejection never waits for ``m_media_cmd_ready``.
    A completion request with ``rej_status`` for a command that failed a check or
    whose PRP list read failed. It never reached the media.

Write start (PRP walker to H2M)
    ``h2m_cmd_valid`` pulses with ``h2m_cmd_tag`` in the cycle a Write's media
    command is accepted (valid and ready of ``m_media_cmd`` gated with the Write
    opcode). H2M keeps a 128-bit pending vector and starts pending Writes round
    robin by tag, so it never refuses a Write. The Write whose done M2H holds
    (``m2h_held_valid``, ``m2h_held_tag``) is started first. H2M offers the first
    read of a chunk only with an FTL credit in hand (``h2m_credit``), and the
    chunk starts, using the credit, when that read is accepted. Up to 8 started
    chunks (16 reads) are outstanding, and each becomes one packet. Because the FTL
    reserved room for every started chunk, it takes each beat within 16 cycles, so
    an R beat of ID 2 never holds up the fetch and list reads behind it for long.

Chunk resolution (H2M or M2H to PRP walker)
    A request names a tag and a 6-bit chunk index, counted in the namespace's 4 KiB
    units from the unit of the command's first LBA. The response gives at most two
    host segments, each inside one host page: ``addr0``/``len0`` and ``addr1``/
    ``len1`` (``len1`` is 0 when there is one). ``len0 + len1`` is the chunk length,
    a multiple of 512 bytes of at most 4,096, shorter for the first chunk when the
    command starts inside a unit and for the last one. ``*_res_rsp_last`` marks the
    command's last chunk. ``*_res_rsp_err`` is set, and no segment given, when the
    chunk starts at or past the end of the command's data (so for every chunk of a
    tag without data), and on the M2H port also when the tag is a Write. The low 5
    address bits of ``addr0`` are PRP1's in every chunk of a command.

Open writes (H2M to M2H)
    ``h2m_open[t]`` is high from the cycle ``h2m_cmd`` names Write t until the last
    beat of its last chunk left on ``m_axis_h2m``. M2H holds a media done of tag t
    while ``h2m_open[t]`` is set.

Media accept (PRP walker to M2H)
    ``media_acc_valid`` pulses with ``media_acc_tag`` in the cycle a media command
    is accepted. M2H keeps the 128-bit vector of tags at the FTL: set the cycle
    after the accept, cleared when a done of the tag is accepted, all cleared by
    ``ctl_clear``. The check is made at the port, in the cycle a first beat is
    accepted, and a drop bit travels with the packet. A packet whose first beat
    names a tag not at the FTL, and a done for such a tag, are accepted and dropped
    with ``ftl_evt_valid`` only. ``ftl_err_valid`` (which sets the tag's error bit)
    is raised only for a tag at the FTL. A done is held while a packet of its tag
    is open at the port; the fence then covers every beat of it.

Media done (M2H to tracker)
    ``done_tag``, ``done_status`` and ``done_fence``: the value ``wr_issue_count``
    had once every write carrying data M2H accepted before the done was issued.
    The tracker releases the completion request when ``wr_ack_count`` has reached
    the fence, that is when ``wr_ack_count - done_fence`` (8-bit) is below 128.

Write counts (write unit)
    ``wr_issue_count`` counts AW transactions accepted from the three sources,
    ``wr_ack_count`` counts B responses, both modulo 256. They differ by at most 16.
    ``wr_err_valid`` names the tag of a data write with an error response in the
    cycle ``wr_ack_count`` advances for it. ``wr_fatal_valid`` reports an error
    response to a CQ (``wr_fatal_msix`` low) or MSI-X write.

Write sources (M2H, completion, interrupt to write unit)
    The unit arbitrates whole transactions round robin on the single write ID;
    the W beats of a transaction follow its AW in order. A CQ entry is one beat at
    the 16-byte aligned slot address with ``awsize`` 5 and a 16-byte strobe in the
    lanes of address bit 4. An MSI-X message is one beat at the message address
    with a 4-byte strobe. An M2H burst has ``m2h_aw_len`` + 1 beats and carries its
    tag for error routing.

Read clients (fetch, PRP walker, H2M to read unit)
    IDs 0, 1 and 2, ``arsize`` 5, INCR bursts. R beats are routed by RID; the read
    unit drives ``m_axi_rready`` from the addressed client's ready.

Completion request (tracker to completion engine)
    Tag, SQID, CID, status (already replaced by Data Transfer Error when the tag's
    error bit is set), DW0, ``creq_deferred`` and ``creq_fw`` (the request came from
    a firmware post, whose result returns on ``fwpost_rsp``).

Tag release (completion engine to tracker and PRP walker)
    ``tag_free_valid`` pulses after the entry's W beat was accepted. The PRP walker
    frees the tag's list slot on it.

Interrupt events (completion engine to interrupt unit)
    One pulse per posted entry of a CQ with interrupts enabled, after its AW was
    accepted, with the CQ's vector.

MSI-X window (registers to interrupt unit)
    ``msix_req_index`` is the dword index of a BAR0 access in 0x2000-0x3FFF, counted
    from 0x2000: table dwords below 0x400, PBA dwords from 0x400. The response pulse
    carries read data; a write also gets a response.

Mailbox (tracker to registers)
    ``mbx_valid`` with ``mbx_tag`` and ``mbx_sqid`` names one command waiting for
    firmware, picked round robin by tag so that none starves; it holds until
    ``mbx_pop``.

Firmware post (registers to tracker)
    Tag, status, DW0 and the deferred flag of a firmware completion. The outcome
    returns from the completion engine on ``fwpost_rsp_valid`` with
    ``fwpost_rsp_busy`` set when a deferred post found its CQ full.

Idle reports (to registers)
    ``rd_idle``: no read outstanding. ``wr_idle``: no write accepted and unacknowledged
    and no burst open. ``h2m_idle``: no started chunk left to send and no read
    outstanding. ``m2h_idle``: no packet or burst open.

Media dispatch
--------------

NVMe sets no order between commands, so the block dispatches media commands in
whatever order keeps every resource busy. Three rules hold. An entry leaves the
tracker's dispatch queue only after the consume that covers it, and then at once,
whatever the state of the PRP walker. A media command waits only for resources it
needs itself. Mailbox commands never wait for media dispatch.

The dispatch queue (16 places, fetch order) keeps the release rule and nothing
else. Its head leaves whenever the release count is not zero and ``ctl_stop`` is
low. Each tag has a three-bit wait state. A mailbox head sets it to mailbox
pending, and a media head to plain, short list, long Read or long Write. A pick
stage takes the lowest eligible tag above the last pick, else the lowest eligible
tag (``rnv_rr_find``, as in the mailbox), and loads it into the empty ``disp_*``
register, clearing its state. Plain tags are always eligible, short lists while
the tracker holds the list credit, long lists while ``prp_slot_free`` is also high,
and long Writes only while ``prp_write_slot_ok`` is high as well. So Writes hold at
most four of the eight list slots, and a long Read passes any long Write that
waits for its share.

While any tag waits in dispatch state, ``rsv_avail_io`` keeps four tags back from
the I/O SQs, so an admin command always finds a tag even when the FTL takes no
media command. When nothing waits, I/O SQs may take all 128 tags.

The PRP walker has three paths after its check stage.

==============  ==================================================================
path            job
==============  ==================================================================
plain           a rejected command, or one of at most two pages, goes from the
                check stage straight to the issue stage
list            a command with a list waits in the list holder while the list is
                read; 2 or 3 entries are written into the command store, 4 or more
                into a pool slot allocated when the walk starts
issue           takes the plain token or the finished list holder, round robin;
                writes the tag table, reads CDW10 to CDW15, raises the media
                command
reject          a register fed by the check stage and the list path, round robin,
                so that a rejection never waits for ``m_media_cmd_ready``
==============  ==================================================================

Only one command is on the list path at a time, so the list reads of one command
do not hold back plain commands, and a long list is never loaded while no slot is
free. The walker keeps a Write bit per slot, which gives ``prp_write_slot_ok``. The issue stage waits only for ``m_media_cmd_ready``, which
every media command needs. It no longer waits for H2M, because the Write start is
a pulse into H2M's pending vector.

M2H keeps the tags at the FTL as a 128-bit vector. The tag table gets a Write
flag, so that a resolution on the M2H port fails for a Write.

==================  ========  ===================================================================
unit                flops     reason
==================  ========  ===================================================================
tracker             +390      dispatch state (256), lane write (68), class stage (30), pick,
                              register and credits (27), class bits in the queue (16)
PRP walker          -17       list holder reuses the list unit's tag; rejection select of 2 flops
H2M                 -403      pending vector (128), but one chunk in flight needs a read queue of
                              2 places, not 16
M2H                 +136      tags at the FTL (128), drop bit, port packet tag, event registers
SQ fetch            +1        admin reserve
==================  ========  ===================================================================

The unit figures come from an open-tool generic synthesis of each unit. ``make
synth`` of the whole design gives 10,146 flip-flops outside the macros, 147 more than
before the rework, within the budget of 11,000. No memory is added.
