FTL microarchitecture
=====================

The Rottnest FTL is built from ten units. All run on ``clk`` and share the
synchronous, active-high reset ``rst``. The top level ``rnv_ftl_top`` only wires
units together, every connection by name, and every unit port has the name of the
wire it connects to. Widths, field positions and encodings come from
``rtl/ftl/include/rnv_ftl_defs.vh``; the tables below give widths at the reference
configuration.

.. code-block:: text

     s_media_cmd, m_media_done,               s_axis_h2m, h2m_credit,
     media_abort                              m_axis_m2h
          |                                        |
   +------v------+  chk, hin, rout, merge   +------v------+
   | rnv_ftl_cmd |<------------------------>|rnv_ftl_hdata|
   | tag context |                          +------+------+
   +--+---+---+--+                                 | hbw, hbr, credits
      |   |   | hrd                         +------v------+
      |   |   +------------------+          | rnv_ftl_buf |<--- fbw, fbr, mbuf,
      |   | hp, opq, hfl         |          | 16 banks    |     slot requests,
      | hm|                      v          +-------------+     releases, pins
      |   |   +--------------+  pg   +----------------+
      |   +-->|rnv_ftl_alloc |------>| rnv_ftl_fsched |--> m_flash_cmd, m_axis_fprog
      |       | streams,     |<------| op table       |<-- s_axis_fread, s_flash_done
      |       | open pages   |       +----------------+
      v       +--------------+            ^ gop   ^ mrd
   +-------------+ miss, slock, mcm  +----------------+
   | rnv_ftl_map |<----------------->| rnv_ftl_mcache |
   | locks, seq  |                   | frames, dirty  |
   +------+------+                   +----------------+
          | m_map (AXI4, 64-bit)          ^ gseg, fall
          | vpc                           |
   +------v------+   vic, sbu       +-----+--------+   tbl, gcop   +--------------+
   | rnv_ftl_blk |<---------------->|  rnv_ftl_gc  |<------------->| rnv_ftl_regs |--> s_fw, fw_irq
   | SB table,   |   sbq, sbc,      | victims, raw |               | config, log  |
   | buckets     |   pfail (alloc)  +--------------+               +--------------+

Units
-----

=====================  ===================  ==========================================================
unit                   module               job
=====================  ===================  ==========================================================
Firmware registers     ``rnv_ftl_regs``     AXI4-Lite slave, configuration, table loading, range, raw
                                            and flush-all operations, counters, event log, ``fw_irq``
Command front end      ``rnv_ftl_cmd``      media command checks, tag context, unit steps of Read and
                                            Write, status merge, done, Flush and FUA waits, abort,
                                            range operations, read fences
Host data              ``rnv_ftl_hdata``    H2M credits and intake at the sector offset, M2H packets
                                            from slots or zeros, merge fills
Data buffer            ``rnv_ftl_buf``      32 slots in 16 banks, bank arbitration, slot allocation by
                                            class with reserves, pins
Map engine             ``rnv_ftl_map``      map memory master, map operations, LPN locks, sequence
                                            counter, bulk moves, VPC changes
Map cache              ``rnv_ftl_mcache``   segment misses, FIFO frame replacement, write-back, loads,
                                            segment locks, map-unit relocation, flush-all
Write allocator        ``rnv_ftl_alloc``    host, GC and map streams, PPN assignment, page assembly,
                                            pads, idle timer, open-page table, pacing, re-placement
Flash scheduler        ``rnv_ftl_fsched``   operation table, per-die queues and priority, flash command
                                            port, program data out, read data in
Superblock manager     ``rnv_ftl_blk``      superblock table, free FIFO, victim buckets, reserve
Garbage collector      ``rnv_ftl_gc``       victim choice and scan, relocation, pacing, erase, parking,
                                            raw operations, read-only detection
=====================  ===================  ==========================================================

The shared pieces in ``rtl/common`` are reused as they are: ``rnv_ram_sp`` and
``rnv_ram_1r1w`` (memory wrappers), ``rnv_fifo``, ``rnv_skid``, ``rnv_rr_arb``,
``rnv_find`` and ``rnv_rr_find``. A unit that is split into several modules
lists its parts in ``rtl/ftl/rnv_ftl.f`` ahead of the unit itself.

Memories and flip-flops
-----------------------

Arrays of 4,096 bits or fewer are built from flip-flops, so every larger array sits
in a macro behind a common wrapper. The wrappers map exactly four macro sizes:
``fakeram7_256x256``, ``fakeram_256x64`` and ``fakeram7_256x32`` (single port,
``rnv_ram_sp``) and ``fakeregfile_128x64`` (one read and one masked write port,
``rnv_ram_1r1w``).

================  ================================  ============================================
unit              memory                            macros
================  ================================  ============================================
``buf``           data buffer, slot s in bank        16 x fakeram7_256x256, word {s[4], beat}
                  s mod 16
``cmd``           tag context (static word and      2 x fakeregfile_128x64
                  count word), 128 rows
``cmd``           new and old PPN of each unit      2 x fakeregfile_128x64, 32 rows used
                  step, written by two pulses
                  that can meet in one cycle
``map``           operation payloads (LPN, new and  2 x fakeregfile_128x64, 16 rows used
                  expected entry, label)
``mcache``        frame dirty bits, 4,096           1 x fakeregfile_128x64, 64 rows used
``alloc``         slot metadata: stream and name,   4 x fakeregfile_128x64, 32 rows used
                  and one sequence memory per
                  stream, because the three
                  position pulses can meet in
                  one cycle
``fsched``        operation payloads (page, slots,  1 x fakeregfile_128x64, 32 rows used
                  stream, requester)
``blk``           superblock table, 1,024 x 64      4 x fakeram_256x64
``blk``           victim buckets, 32 x 1,024 bits   1 x fakeram7_256x256, 128 rows used
``blk``           dies waiting to be retired        1 x fakeram_256x64, four 16-bit masks a
                                                    word
================  ================================  ============================================

A macro's read data is defined only in the cycle after a read. In every other
cycle its output is undefined, whereas the behavioural wrappers hold the last word
read, so every unit uses read data only in the cycle after its read or registers
it then. The map engine reads the payload of its staged operation again in every
cycle that the stage waits and in the cycle of a finish, because the response is
driven from the register file output in the cycle after the finish.

The free FIFO is a list linked through the superblock table: the VPC field of a
FREE entry holds the next free superblock.

Valid bits, states, pin counts, lock LPNs and everything compared in parallel stay
in flip-flops. The budget is 12,000 flip-flops outside the macros for the whole
FTL. Each unit starts from the allocation below, which leaves 100 in hand; a
designer who needs more records the change and what pays for it.

==========  ==========
unit        flip-flops
==========  ==========
``regs``    1,300
``cmd``     1,400
``hdata``   1,600
``buf``     1,000
``map``     1,500
``mcache``  700
``alloc``   1,200
``fsched``  1,800
``blk``     500
``gc``      900
total       11,900
==========  ==========

A 256-bit register costs 256 flip-flops, so data paths keep at most two beat
registers per direction, except that the M2H path of ``hdata`` and the program
data path of ``fsched`` each have a 4-beat queue, which covers the buffer's
2-cycle read latency at one beat a cycle.

Names and encodings
-------------------

A physical unit number (PPN) is ``{superblock, page, die, unit}`` with 10, 12, 4
and 2 bits, 28 bits in all, unit in the low bits. A page address (``*_page`` on
the ports below) is the PPN without its unit field. A logical unit number (LPN) is
28 bits; its segment is LPN bits 27:10 and its index in the segment bits 9:0.

A map entry is 32 bits. Bits 31:30 = 00 mark a PPN in bits 27:0; the reserved
values are UNMAPPED (0xFFFF_FFFF) and UNCORRECTABLE (0xFFFF_FFFE). A segment
directory entry holds a flash PPN (bits 31:30 = 00), a frame number (01, frame in
bits 11:0), NEVER_WRITTEN (0xFFFF_FFFF) or SEG_LOST (0xFFFF_FFFE, the segment's
only copy was uncorrectable). Erased flash and an erased map memory filled with
ones therefore read as UNMAPPED and NEVER_WRITTEN.

Unit metadata is 96 bits: name (LPN or segment, zero-extended) in bits 31:0,
sequence number in bits 79:32 and kind in bits 95:80 (1 data, 2 map, 3 pad, 4
raw).

Internal interface rules
------------------------

Every internal interface uses one of four forms.

* Handshake (``*_valid`` and ``*_ready``): a transfer happens in a cycle where both
  are high. Once valid is high it stays high, with its payload unchanged, until the
  transfer. Ready may wait for valid.
* Request and response (``*_req_*``, then ``*_rsp_*`` or ``*_done_*``): the
  request is a handshake and the response a one-cycle pulse with no backpressure,
  which the requester must take. Several requests may be outstanding unless the
  interface says otherwise. Responses come in request order, except where the
  response carries a label (``*_id``) or a slot that names the request.
* Pulse (``*_valid`` without ``*_ready``): one cycle, no backpressure; the receiver
  takes every pulse, one per cycle at most.
* Level: a plain signal, meaningful in every cycle.

Every per-command and per-unit step is done in hardware and pipelined. Nothing
loops over a RAM and nothing divides: unit numbers, buckets and segment numbers
are shifts and masks, and a superblock's unit count is a multiply by the number of
good dies. Every output that crosses between units is driven from a register or
through at most one level of simple gating from one, so that each unit can be
timed on its own at 333 MHz. Every valid, ready and pulse output is low while ``rst`` is high.
The FTL has no clear signal of its own: a media abort is handled inside the
command front end and host data units, and every other unit carries on.

A slot has exactly one owner at a time. It is allocated to its requester,
changes owner only where an interface below says so, and is released once, by
its last owner. The buffer frees it when it has been released and holds no pin.

Configuration and status
------------------------

The registers drive the configuration levels. Every ``cfg_*`` value except
``cfg_enable``, ``cfg_pause``, the watermarks and ``cfg_idle_time`` changes only
while ``cfg_enable`` is low, so the units may sample the others at any time.
``cfg_seq_load`` pulses only while ``cfg_enable`` is low. While ``cfg_enable`` is
low the command front end accepts no media command, host data grants no credit,
the collector starts nothing and the allocator's idle timer stops. ``cfg_pause``
stops new media commands and new victims and lets all other work finish. While
it is high the allocator pads a stream's open page once no host or GC request
waits and the page has had no new position for 4,096 cycles. The wait keeps a
victim or flush-all that runs through the pause from padding a page for each of
its units.

====================  =====  =============================  ===================================================
signal                width  to                             meaning
====================  =====  =============================  ===================================================
``cfg_enable``        1      cmd, hdata, alloc, gc, mcache  the FTL is enabled (ENABLE register)
``cfg_pause``         1      cmd, gc                        start no new host command or victim
``cfg_lbads``         4      cmd, hdata                     LBA data size, 9 to 12
``cfg_capacity``      29     cmd                            namespace capacity in 4 KiB units
``cfg_last_page``     12     alloc, gc                      pages per block minus one
``cfg_die_mask``      16     blk                            dies present on the back end
``cfg_wm_start``      11     gc                             GC start watermark (free superblocks)
``cfg_wm_stop``       11     gc                             GC stop watermark
``cfg_wm_urgent``     11     gc                             host-write pacing watermark
``cfg_wm_reserve``    11     blk, gc                        superblocks the host stream never takes
``cfg_bucket_shift``  5      blk                            bucket = VPC >> shift, capped at 31
``cfg_idle_time``     16     alloc                          cycles / 256 before an open page is padded, 0 never
``cfg_dir_base``      52     map                            segment directory base, address bits 63:12
``cfg_ftab_base``     52     map                            frame table base, address bits 63:12
``cfg_frame_base``    52     map                            frame 0 base, address bits 63:12
``cfg_frames``        13     mcache                         number of frames, 1 to 4,096
``cfg_seq_load``      1      map                            pulse: load the sequence counter
``cfg_seq_value``     48     map                            value loaded by cfg_seq_load
====================  =====  =============================  ===================================================

``map_fatal`` rises after the first error response on the map memory master and
stays high until reset. ``read_only`` follows the garbage collector's view of
reclaimable space. The idle levels are used for the pause status and are high
only when the unit holds no work.

===============  =====  ============================  ============================================
signal           width  to                            meaning
===============  =====  ============================  ============================================
``cmd_idle``     1      regs                          no tag, range operation or unit in flight
``map_idle``     1      regs                          no map operation or bulk move in flight
``mcache_idle``  1      regs                          no load, write-back or flush-all in flight
``alloc_idle``   1      regs                          no open position waiting and no page queued
``fsched_idle``  1      regs                          no flash operation outstanding
``map_seq``      48     regs, mcache                  the next sequence number
``map_fatal``    1      regs, cmd, gc, mcache, alloc  level: map memory returned an error response
``read_only``    1      regs, cmd                     level: no reclaimable space; Writes fail
===============  =====  ============================  ============================================

Events and counters
    Each source pulses at most one event a cycle. The registers keep one holding
    register per source in front of the event log; a pulse that finds its holding
    register full is dropped and sets the log's overflow bit. Event types and
    values are the ``RNV_FTL_EVT_*`` list, specified with the event log. Counter
    pulses add one to their register.

====================  =====  ======  =====================================
signal                width  from    meaning
====================  =====  ======  =====================================
``cmd_evt_valid``     1      cmd     pulse: event
``cmd_evt_type``      4      cmd     event type
``cmd_evt_value``     32     cmd     event value
``map_evt_valid``     1      map     pulse: event
``map_evt_type``      4      map     event type
``map_evt_value``     32     map     event value
``mcache_evt_valid``  1      mcache  pulse: event
``mcache_evt_type``   4      mcache  event type
``mcache_evt_value``  32     mcache  event value
``alloc_evt_valid``   1      alloc   pulse: event
``alloc_evt_type``    4      alloc   event type
``alloc_evt_value``   32     alloc   event value
``cnt_host_read``     1      cmd     pulse: one host unit read
``cnt_host_write``    1      cmd     pulse: one host unit written
``cnt_gc_unit``       1      alloc   pulse: one GC-stream unit programmed
``cnt_map_unit``      1      alloc   pulse: one map-stream unit programmed
====================  =====  ======  =====================================

Interfaces between units
------------------------

Map operations (``hm`` from cmd, ``gm`` from gc, ``am`` from alloc, to map)
    A map operation acts on the entry of one LPN. The map engine resolves the LPN's
    segment to its frame, parks the operation while the segment is missing or
    locked, and runs it when the segment is resident. A parked operation holds no
    LPN lock. Responses carry the request's ``*_req_id`` and come in any order.

    ================  =========================================================
    operation         action
    ================  =========================================================
    ``LOOKUP``        read the entry, take no lock; ``*_rsp_old`` is the entry
    ``LOOKUP_LOCK``   wait for and take the LPN lock, read the entry, keep the
                      lock after the response (``hm`` only)
    ``EXCHANGE``      wait for and take the lock, read the entry, write
                      ``*_req_new``, release the lock after the write response
    ``XCHG_HELD``     as ``EXCHANGE`` on a lock this port took by
                      ``LOOKUP_LOCK`` on the same LPN (``hm`` only)
    ``CAS``           as ``EXCHANGE``, but write only when the entry equals
                      ``*_req_cmp``; ``*_rsp_ok`` says it did (``gm``, ``am``)
    ``UNLOCK``        release a lock taken by ``LOOKUP_LOCK``, no memory access
                      (``hm`` only)
    ================  =========================================================

    A write of a PPN takes the next sequence number, returned in ``*_rsp_seq``;
    a write of a reserved value takes none. Every write sends one transfer on
    ``vpc`` after its write response and before its own response: the old
    entry's superblock loses a unit if the old entry is a PPN, and the new
    entry's gains one if the new entry is a PPN. A locking operation on an LPN that
    is locked waits; operations on other LPNs pass it, and ``LOOKUP`` never waits
    for a lock. The engine holds at most 16 operations, parked ones included, and
    keeps two of them free for each of ``gm`` and ``am``, so relocation and
    re-placement never queue behind host operations. A ``LOOKUP_LOCK`` keeps its
    entry while its lock is held, and ``XCHG_HELD`` and ``UNLOCK`` name the held
    lock by LPN and reuse that entry, so they are taken even when every other entry
    is in use. ``cmd`` has at most 8 locking operations (``LOOKUP_LOCK`` or
    ``EXCHANGE``, waiting or held) on ``hm`` at a time, and at most 12 operations
    in all, a held lock counting until its ``XCHG_HELD`` or ``UNLOCK`` is
    answered. It raises a waiting ``XCHG_HELD`` or ``UNLOCK`` ahead of any new
    operation, so every ``hm`` request is taken within a few cycles. When ``map_fatal`` is high every operation is
    still answered, and a response given while it is high means failure.

================  =====  ====  ===========================================
signal            width  from  meaning
================  =====  ====  ===========================================
``hm_req_valid``  1      cmd   handshake
``hm_req_ready``  1      map   handshake
``hm_req_op``     3      cmd   RNV_FTL_MOP_* operation
``hm_req_lpn``    28     cmd   LPN of the entry
``hm_req_new``    32     cmd   entry written by an exchange or CAS
``hm_req_id``     8      cmd   requester label, returned with the response
``hm_rsp_valid``  1      map   pulse: operation finished
``hm_rsp_id``     8      map   label of the request
``hm_rsp_old``    32     map   entry before the operation
``hm_rsp_seq``    48     map   sequence number of a PPN written
================  =====  ====  ===========================================

================  =====  ====  ===========================================
signal            width  from  meaning
================  =====  ====  ===========================================
``gm_req_valid``  1      gc    handshake
``gm_req_ready``  1      map   handshake
``gm_req_op``     3      gc    RNV_FTL_MOP_* operation
``gm_req_lpn``    28     gc    LPN of the entry
``gm_req_new``    32     gc    entry written by an exchange or CAS
``gm_req_cmp``    32     gc    entry a CAS expects
``gm_req_id``     8      gc    requester label, returned with the response
``gm_rsp_valid``  1      map   pulse: operation finished
``gm_rsp_id``     8      map   label of the request
``gm_rsp_old``    32     map   entry before the operation
``gm_rsp_ok``     1      map   CAS: the entry matched and was written
``gm_rsp_seq``    48     map   sequence number of a PPN written
================  =====  ====  ===========================================

================  =====  =====  ===========================================
signal            width  from   meaning
================  =====  =====  ===========================================
``am_req_valid``  1      alloc  handshake
``am_req_ready``  1      map    handshake
``am_req_op``     3      alloc  RNV_FTL_MOP_* operation
``am_req_lpn``    28     alloc  LPN of the entry
``am_req_new``    32     alloc  entry written by an exchange or CAS
``am_req_cmp``    32     alloc  entry a CAS expects
``am_req_id``     8      alloc  requester label, returned with the response
``am_rsp_valid``  1      map    pulse: operation finished
``am_rsp_id``     8      map    label of the request
``am_rsp_old``    32     map    entry before the operation
``am_rsp_ok``     1      map    CAS: the entry matched and was written
``am_rsp_seq``    48     map    sequence number of a PPN written
================  =====  =====  ===========================================

Valid-unit counts (``vpc``, map to blk)
    One transfer for each write that moves a unit into or out of a superblock. ``vpc_inc`` and ``vpc_dec`` may be
    set together and name different superblocks. The superblock manager applies
    transfers in order and pulses ``vic_zero`` when the current victim's count
    reaches zero. Map units reach this port from the map cache through ``vpcm``.

==============  =====  ====  =======================================
signal          width  from  meaning
==============  =====  ====  =======================================
``vpc_valid``   1      map   handshake
``vpc_ready``   1      blk   handshake
``vpc_inc``     1      map   add one to the VPC of vpc_inc_sb
``vpc_inc_sb``  10     map   superblock gaining a unit
``vpc_dec``     1      map   subtract one from the VPC of vpc_dec_sb
``vpc_dec_sb``  10     map   superblock losing a unit
==============  =====  ====  =======================================

Map-unit relocation (``gseg``, gc to mcache)
    The collector offers every map unit it reads from a victim. The unit is valid
    when the segment's directory entry is ``gseg_req_ppn``, or the segment is
    cached and its frame's clean copy is ``gseg_req_ppn``. The map cache checks
    this without a lock first. A valid unit then takes a map-stream PPN on ``mp``
    with the request's slot, and only then does the map cache lock the segment and
    check again. If the unit is still valid it becomes the segment's copy
    (directory or frame table updated, ``vpcm`` moves the unit), otherwise its
    position is a pad. Either way ``gseg_rsp_taken`` says the slot went to the
    allocator. A valid unit with ``gseg_req_lost`` takes no PPN: under the lock an
    uncached segment's directory becomes SEG_LOST, a cached one is marked dirty
    and loses its clean copy, the unit is counted out of the victim and an event
    is logged. When ``gseg_rsp_taken`` is low the collector keeps the slot and
    releases it. Requests are answered in order.

==================  =====  ======  ==============================================
signal              width  from    meaning
==================  =====  ======  ==============================================
``gseg_req_valid``  1      gc      handshake
``gseg_req_ready``  1      mcache  handshake
``gseg_req_slot``   5      gc      slot holding the map unit read from the victim
``gseg_req_seg``    18     gc      segment named by the unit metadata
``gseg_req_ppn``    28     gc      PPN the unit was read from
``gseg_req_lost``   1      gc      the unit data is uncorrectable
``gseg_rsp_valid``  1      mcache  pulse: request finished
``gseg_rsp_slot``   5      mcache  slot of the request
``gseg_rsp_taken``  1      mcache  the slot went to the allocator as a position
==================  =====  ======  ==============================================

Raw data moves (``rmove``, gc to map)
    A 4 KiB copy between a raw-operation buffer in map memory and a slot, used by
    raw reads and programs. One move at a time.

====================  =====  ====  ==============================
signal                width  from  meaning
====================  =====  ====  ==============================
``rmove_req_valid``   1      gc    handshake
``rmove_req_ready``   1      map   handshake
``rmove_req_dir``     2      gc    to slot or to map memory
``rmove_req_slot``    5      gc    slot
``rmove_req_addr``    52     gc    map memory address bits 63:12
``rmove_done_valid``  1      map   pulse: the 4 KiB move finished
``rmove_done_err``    1      map   map memory returned an error
====================  =====  ====  ==============================

Stream positions (``hp`` from cmd, ``gp`` from gc, ``mp`` from mcache, to alloc)
    A request asks for the next PPN of the port's stream for the unit in
    ``*_req_slot``. The allocator holds ready low while the stream has no open
    superblock, while pacing holds the host stream back, and while its page table
    is full. With the response the slot becomes a position of an open page and
    the allocator owns it; the requester may still write the slot until it sends
    ``*_pos`` for it, and must send exactly one. A position with ``*_pos_pad``
    is programmed as a pad, otherwise with kind data (``hp``, ``gp``) or map
    (``mp``), the request's name and ``*_pos_seq``. A page is handed to the flash
    scheduler when all its positions are decided and it is full or padded.
    Responses come in request order. The host stream never opens a reserve
    superblock; the other two may.

================  =====  =====  ================================
signal            width  from   meaning
================  =====  =====  ================================
``hp_req_valid``  1      cmd    handshake
``hp_req_ready``  1      alloc  handshake
``hp_req_slot``   5      cmd    slot of the unit
``hp_req_name``   32     cmd    LPN, zero-extended
``hp_rsp_valid``  1      alloc  pulse: PPN assigned
``hp_rsp_slot``   5      alloc  slot of the request
``hp_rsp_ppn``    28     alloc  PPN of the position
``hp_pos_valid``  1      cmd    pulse: the position is decided
``hp_pos_slot``   5      cmd    slot of the position
``hp_pos_pad``    1      cmd    program the position as a pad
``hp_pos_seq``    48     cmd    sequence number for the metadata
================  =====  =====  ================================

================  =====  =====  ================================
signal            width  from   meaning
================  =====  =====  ================================
``gp_req_valid``  1      gc     handshake
``gp_req_ready``  1      alloc  handshake
``gp_req_slot``   5      gc     slot of the unit
``gp_req_name``   32     gc     LPN, zero-extended
``gp_rsp_valid``  1      alloc  pulse: PPN assigned
``gp_rsp_slot``   5      alloc  slot of the request
``gp_rsp_ppn``    28     alloc  PPN of the position
``gp_pos_valid``  1      gc     pulse: the position is decided
``gp_pos_slot``   5      gc     slot of the position
``gp_pos_pad``    1      gc     program the position as a pad
``gp_pos_seq``    48     gc     sequence number for the metadata
================  =====  =====  ================================

================  =====  ======  ================================
signal            width  from    meaning
================  =====  ======  ================================
``mp_req_valid``  1      mcache  handshake
``mp_req_ready``  1      alloc   handshake
``mp_req_slot``   5      mcache  slot of the unit
``mp_req_name``   32     mcache  segment, zero-extended
``mp_rsp_valid``  1      alloc   pulse: PPN assigned
``mp_rsp_slot``   5      alloc   slot of the request
``mp_rsp_ppn``    28     alloc   PPN of the position
``mp_pos_valid``  1      mcache  pulse: the position is decided
``mp_pos_slot``   5      mcache  slot of the position
``mp_pos_pad``    1      mcache  program the position as a pad
``mp_pos_seq``    48     mcache  sequence number for the metadata
================  =====  ======  ================================

Flushes (``hfl`` from cmd, ``gfl`` from gc, ``mfl`` from mcache, to alloc)
    A flush is done when every position of the named streams whose PPN was granted
    before the request transfer is programmed, including re-placements after a
    failed program. The allocator pads the open pages of those streams at once.
    One request per port at a time.

===================  =====  =====  =========================================
signal               width  from   meaning
===================  =====  =====  =========================================
``hfl_req_valid``    1      cmd    handshake
``hfl_req_ready``    1      alloc  handshake
``hfl_req_streams``  3      cmd    streams to flush: bit 0 host, 1 GC, 2 map
``hfl_done_valid``   1      alloc  pulse: flush finished
===================  =====  =====  =========================================

===================  =====  =====  =========================================
signal               width  from   meaning
===================  =====  =====  =========================================
``gfl_req_valid``    1      gc     handshake
``gfl_req_ready``    1      alloc  handshake
``gfl_req_streams``  3      gc     streams to flush: bit 0 host, 1 GC, 2 map
``gfl_done_valid``   1      alloc  pulse: flush finished
===================  =====  =====  =========================================

===================  =====  ======  =========================================
signal               width  from    meaning
===================  =====  ======  =========================================
``mfl_req_valid``    1      mcache  handshake
``mfl_req_ready``    1      alloc   handshake
``mfl_req_streams``  3      mcache  streams to flush: bit 0 host, 1 GC, 2 map
``mfl_done_valid``   1      alloc   pulse: flush finished
===================  =====  ======  =========================================

Open-page query (``opq``, cmd to alloc)
    Asks whether a PPN from a lookup lies in a page whose slots the allocator still
    holds: open, queued, being programmed, or failed and not yet released. On a
    hit the allocator pins the slot in the buffer (``pin``) no later than the
    response and releases no slot of that page before the pin. The pin is dropped
    by ``unpin`` after the reader is done. Answers come in request order. ``cmd``
    holds at most 15 pins at a time, so a 4-bit pin count never overflows.

=================  =====  =====  =======================================
signal             width  from   meaning
=================  =====  =====  =======================================
``opq_req_valid``  1      cmd    handshake
``opq_req_ready``  1      alloc  handshake
``opq_req_ppn``    28     cmd    PPN from a lookup
``opq_rsp_valid``  1      alloc  pulse: answer, in request order
``opq_rsp_hit``    1      alloc  the PPN is in a slot that is now pinned
``opq_rsp_slot``   5      alloc  the pinned slot
=================  =====  =====  =======================================

Read fences (``gfn`` from gc, ``afn`` from alloc, to cmd)
    ``cmd`` counts every ``LOOKUP`` and ``LOOKUP_LOCK`` it issues in one of two
    epochs and retires it when its PPN is no longer needed: for a reserved entry
    at the response, for a hit when ``opq`` answers, and for a flash read when the
    unit's ``hrd_rsp`` arrives. A fence request flips the epoch; its done pulses
    when the old epoch has retired everything. A request that arrives while a
    flip is draining is served by the next flip. The collector fences before
    every erase, after the victim's count reached zero. The allocator fences
    after the last re-placement CAS of a failed page and before it releases the
    page's slots. Each lookup that could have returned a PPN of that superblock or
    page was issued before the fence, so it has retired when done pulses.

==================  =====  ====  =========================================================
signal              width  from  meaning
==================  =====  ====  =========================================================
``gfn_req_valid``   1      gc    handshake
``gfn_req_ready``   1      cmd   handshake
``gfn_done_valid``  1      cmd   pulse: every lookup issued before the request has retired
==================  =====  ====  =========================================================

==================  =====  =====  =========================================================
signal              width  from   meaning
==================  =====  =====  =========================================================
``afn_req_valid``   1      alloc  handshake
``afn_req_ready``   1      cmd    handshake
``afn_done_valid``  1      cmd    pulse: every lookup issued before the request has retired
==================  =====  =====  =========================================================

Superblocks (``sbq``, ``sbc`` and ``pfail``, alloc to blk)
    ``sbq`` takes the oldest superblock of the free FIFO. For the host stream it
    waits while the free count is at or below ``cfg_wm_reserve``. The superblock
    becomes open, of kind map for the map stream and data otherwise, and
    ``sbq_rsp_dies`` is its good-die mask ANDed with ``cfg_die_mask``. ``sbc``
    reports a superblock closed with every page programmed, which makes it a GC
    candidate in the bucket of its count. ``pfail`` names a die whose block in an
    open superblock failed a program: the allocator writes that block no further,
    and the superblock manager drops the die from the superblock's mask when it is
    next freed.

==================  =====  =====  ==================================================
signal              width  from   meaning
==================  =====  =====  ==================================================
``sbq_req_valid``   1      alloc  handshake
``sbq_req_ready``   1      blk    handshake
``sbq_req_stream``  2      alloc  stream asking
``sbq_rsp_valid``   1      blk    pulse: superblock granted
``sbq_rsp_sb``      10     blk    superblock, now open
``sbq_rsp_dies``    16     blk    good-die mask
``sbc_valid``       1      alloc  pulse: superblock closed and every page programmed
``sbc_sb``          10     alloc  superblock
``pfail_valid``     1      alloc  pulse: program failed on one die
``pfail_sb``        10     alloc  superblock
``pfail_die``       4      alloc  die whose block is retired at the next erase
==================  =====  =====  ==================================================

Pacing (``pace``, gc to alloc)
    While ``pace_on`` is set the allocator adds ``pace_invalid_units`` to a
    19-bit saturating accumulator for each GC-stream PPN it grants, and grants a
    host-stream PPN only when the accumulator holds at least ``pace_valid_units``,
    which it then subtracts. A pulse with ``pace_on`` low clears the accumulator
    and stops pacing. Re-placements are never paced.

======================  =====  ====  ====================================
signal                  width  from  meaning
======================  =====  ====  ====================================
``pace_valid``          1      gc    pulse: new pacing setting
``pace_on``             1      gc    pace host PPNs
``pace_valid_units``    19     gc    V, valid units of the victim at pick
``pace_invalid_units``  19     gc    C - V
======================  =====  ====  ====================================

Flash operations (``hrd`` from cmd, ``mrd`` from mcache, ``gop`` from gc, to fsched)
    The scheduler gives each operation an id of its own, keeps at most two
    operations a die at the back end, and issues a die's operations in the order
    it accepted them from one port. Between ports it serves host reads and segment
    loads first, then GC work while the host stream is paced, then host, GC and map
    programs, then background GC reads, then erases and raw operations. It never
    issues an operation whose slots are not allocated. A read writes the sectors in
    ``hrd_req_sectors`` (all sectors for ``mrd`` and ``gop``) of each unit into its
    slot on ``fbw`` and pulses the unit's response after its last beat transferred,
    so the data is in the slot. Read responses of one operation come in unit
    order; responses of different operations interleave. A ``gop`` program (raw
    only) sends the units outside ``gop_req_units`` as pads and gives every unit
    the metadata {raw, sequence 0, ``gop_req_name``}. ``gop_done`` answers every
    program and erase, naming its die; the collector keeps at most one such
    operation a die.

===================  =====  ======  =====================================
signal               width  from    meaning
===================  =====  ======  =====================================
``hrd_req_valid``    1      cmd     handshake
``hrd_req_ready``    1      fsched  handshake
``hrd_req_page``     26     cmd     page: PPN bits above the unit field
``hrd_req_units``    4      cmd     units to read
``hrd_req_slots``    20     cmd     slot of unit u in bits 5u+4:5u
``hrd_req_sectors``  8      cmd     512-byte sectors written to each slot
``hrd_rsp_valid``    1      fsched  pulse: one unit is in its slot
``hrd_rsp_slot``     5      fsched  slot of the unit
``hrd_rsp_dstat``    2      fsched  data status
===================  =====  ======  =====================================

=================  =====  ======  ==============================
signal             width  from    meaning
=================  =====  ======  ==============================
``mrd_req_valid``  1      mcache  handshake
``mrd_req_ready``  1      fsched  handshake
``mrd_req_ppn``    28     mcache  PPN of the segment copy
``mrd_req_slot``   5      mcache  slot for the unit
``mrd_rsp_valid``  1      fsched  pulse: the unit is in its slot
``mrd_rsp_slot``   5      fsched  slot of the unit
``mrd_rsp_dstat``  2      fsched  data status
``mrd_rsp_mstat``  2      fsched  metadata status
``mrd_rsp_meta``   96     fsched  metadata
=================  =====  ======  ==============================

===================  =====  ======  ======================================
signal               width  from    meaning
===================  =====  ======  ======================================
``gop_req_valid``    1      gc      handshake
``gop_req_ready``    1      fsched  handshake
``gop_req_op``       2      gc      read, program or erase
``gop_req_raw``      1      gc      a raw operation, at raw priority
``gop_req_page``     26     gc      page (an erase ignores the page field)
``gop_req_units``    4      gc      units to read or program
``gop_req_slots``    20     gc      slot of unit u in bits 5u+4:5u
``gop_req_name``     32     gc      metadata name of a raw program
``gop_rsp_valid``    1      fsched  pulse: one read unit is in its slot
``gop_rsp_slot``     5      fsched  slot of the unit
``gop_rsp_dstat``    2      fsched  data status
``gop_rsp_mstat``    2      fsched  metadata status
``gop_rsp_meta``     96     fsched  metadata
``gop_done_valid``   1      fsched  pulse: a program or erase finished
``gop_done_die``     4      fsched  die of the operation
``gop_done_status``  2      fsched  flash status
===================  =====  ======  ======================================

Slots (gc, mcache and alloc to buf)
    ``gsl`` and ``msl`` allocate one slot each, from the GC and map class or, for
    ``gsl_req_class`` raw, from the raw class. The buffer grants a slot of a class
    while the class has a free slot of its reserve, or a shared slot is free above
    the unused reserves of the other classes (host write 4, host read 4, GC and map
    10, raw 1 of 32). The collector holds at most 6 slots and the map cache at most
    4, counting every slot each allocated until the buffer frees it, so both always
    find room in their shared reserve. A requester at its limit whose slots wait in
    open pages flushes its streams (``gfl``, ``mfl``) so that those pages are
    padded and programmed. ``grel``, ``mrel`` and ``arel`` release a slot, ``pin``
    adds a reader; a pin and a release of one slot in the same cycle take the pin
    first.

=================  =====  ======  ================================
signal             width  from    meaning
=================  =====  ======  ================================
``gsl_req_valid``  1      gc      handshake
``gsl_req_ready``  1      buf     handshake
``gsl_req_class``  2      gc      GC or raw
``gsl_rsp_valid``  1      buf     pulse: slot allocated
``gsl_rsp_slot``   5      buf     slot
``msl_req_valid``  1      mcache  handshake, class GC and map
``msl_req_ready``  1      buf     handshake
``msl_rsp_valid``  1      buf     pulse: slot allocated
``msl_rsp_slot``   5      buf     slot
``grel_valid``     1      gc      pulse: release a slot
``grel_slot``      5      gc      slot
``mrel_valid``     1      mcache  pulse: release a slot
``mrel_slot``      5      mcache  slot
``arel_valid``     1      alloc   pulse: release a programmed slot
``arel_slot``      5      alloc   slot
``pin_valid``      1      alloc   pulse: pin a slot for a reader
``pin_slot``       5      alloc   slot
=================  =====  ======  ================================

Buffer data ports (``fbw`` and ``fbr`` from fsched, ``mbuf`` from map)
    A port addresses one 32-byte beat of one slot. Every port carries at most one
    beat a cycle. The buffer arbitrates each bank round robin between the ports
    that address it, so a port waits only while another port uses the same bank.
    A read response comes exactly ``RNV_FTL_BUF_RD_LAT`` (2) cycles after its
    request transferred, with no backpressure, so a reader requests only with room
    for the data. A read that transfers after a write of the same beat returns the
    written data.

=============  =====  ======  ========================
signal         width  from    meaning
=============  =====  ======  ========================
``fbw_valid``  1      fsched  handshake
``fbw_ready``  1      buf     handshake
``fbw_slot``   5      fsched  slot
``fbw_beat``   7      fsched  32-byte beat of the slot
``fbw_data``   256    fsched  data
=============  =====  ======  ========================

=================  =====  ======  ========================================================
signal             width  from    meaning
=================  =====  ======  ========================================================
``fbr_req_valid``  1      fsched  handshake
``fbr_req_ready``  1      buf     handshake
``fbr_req_slot``   5      fsched  slot
``fbr_req_beat``   7      fsched  beat
``fbr_rsp_valid``  1      buf     pulse: data, RNV_FTL_BUF_RD_LAT cycles after the request
``fbr_rsp_data``   256    buf     data
=================  =====  ======  ========================================================

==================  =====  ====  =============================================================
signal              width  from  meaning
==================  =====  ====  =============================================================
``mbuf_req_valid``  1      map   handshake
``mbuf_req_ready``  1      buf   handshake
``mbuf_req_write``  1      map   write, else read
``mbuf_req_slot``   5      map   slot
``mbuf_req_beat``   7      map   beat
``mbuf_req_data``   256    map   write data
``mbuf_rsp_valid``  1      buf   pulse: read data, RNV_FTL_BUF_RD_LAT cycles after the request
``mbuf_rsp_data``   256    buf   read data
==================  =====  ====  =============================================================

Range operations (``rop``, regs to cmd)
    Unmap or mark uncorrectable every LPN from ``rop_req_lpn`` for
    ``rop_req_count`` LPNs: one ``EXCHANGE`` each on ``hm`` with UNMAPPED or
    UNCORRECTABLE, in LPN order, with as many in flight as the host traffic leaves
    room for. Done follows the last response. The registers check the range
    against ``cfg_capacity`` and send one operation at a time.

==================  =====  ====  ============================================
signal              width  from  meaning
==================  =====  ====  ============================================
``rop_req_valid``   1      regs  handshake
``rop_req_ready``   1      cmd   handshake
``rop_req_op``      2      regs  unmap or mark uncorrectable
``rop_req_lpn``     28     regs  first LPN
``rop_req_count``   29     regs  number of LPNs, at least 1
``rop_done_valid``  1      cmd   pulse: every entry of the range is written
``rop_done_err``    1      cmd   the operation was cut short by a fatal error
==================  =====  ====  ============================================

Flush-all (``fall``, regs to mcache)
    The map cache writes back every frame that is dirty when it reaches it, in
    frame order, then flushes all three streams on ``mfl``, then pulses done.
    Firmware issues it with the FTL paused and idle.

===================  =====  ======  =================================================================
signal               width  from    meaning
===================  =====  ======  =================================================================
``fall_req_valid``   1      regs    handshake
``fall_req_ready``   1      mcache  handshake
``fall_done_valid``  1      mcache  pulse: every dirty frame written back and every stream programmed
===================  =====  ======  =================================================================

Interfaces inside the command path
----------------------------------

These connect the command front end, host data and the buffer.

``chk`` asks, at the first beat of each H2M packet, whether the chunk is kept
(a Write's tag, at the FTL, chunk inside the command) and where it lands. A
``chk`` that names the Write still in the command checks waits until the checks
hand it on, at most six cycles, because a Flush or FUA Write without room is
never taken and the hand-on goes ahead of unit finishes. A ``chk`` that names any
other command still in the checks is answered at once with a sink, and so is
every ``chk`` taken while ``media_abort_req`` is high. After the request falls, a
late packet of a dropped Write is sunk by its tag's context row. Each row carries a
one-bit epoch that flips when the request rises, and a chunk is kept only against
a Write row of the current epoch. A Write still in the checks when the request
rose, or taken while it is high, never writes its row. From the request's second
cycle to the first cycle after it falls, the command front end therefore writes the
kind as none in the row of the last command it took. A second request brings the
epoch back to the value of a row written before the first, which is why every
chunk of a dropped tag must end before the next request.

Host data takes the slot that the buffer offers on ``hsl`` against one of its
reservations, writes the packet's beats from beat ``16 x chk_rsp_first`` on, and
reports the end on ``hin``. A flagged chunk, or one that ended early or late, is
released by host data and reported with ``hin_flag``; a sunk packet returns its
reservation on ``credit_drop``. Host data pulses ``h2m_credit`` once for each
``credit_take`` while ``credit_avail`` is high, keeping at most 32 credits out.
The buffer keeps at most 8 host-write slots reserved ahead of their packets, so
credits that the host interface holds for Writes it has not started never take
the shared slots that Reads need.

``rout`` sends one Read chunk on M2H from a slot or as zeros, beats
``16 x rout_req_first`` to ``16 x (first + count) - 1`` of the slot, and then
releases the slot (a host-read slot) or unpins it (an open-page hit). ``merge``
fills the sectors of a write slot that the host did not send, with zeros or from
a pinned slot.

=================  =====  =====  ========================================================================
signal             width  from   meaning
=================  =====  =====  ========================================================================
``chk_req_valid``  1      hdata  handshake: first beat of an H2M packet
``chk_req_ready``  1      cmd    handshake
``chk_req_tag``    7      hdata  tag
``chk_req_chunk``  6      hdata  chunk index
``chk_rsp_valid``  1      cmd    pulse: answer
``chk_rsp_keep``   1      cmd    store the chunk; otherwise sink it
``chk_rsp_first``  3      cmd    first sector of the chunk in its unit
``chk_rsp_count``  4      cmd    sectors in the chunk
``hin_valid``      1      hdata  pulse: the packet of the last chk_req ended; a kept chunk is in hin_slot
``hin_slot``       5      hdata  slot
``hin_flag``       1      hdata  the chunk was flagged, or ended early or late
=================  =====  =====  ========================================================================

=====================  =====  =====  ================================================
signal                 width  from   meaning
=====================  =====  =====  ================================================
``rout_req_valid``     1      cmd    handshake
``rout_req_ready``     1      hdata  handshake
``rout_req_tag``       7      cmd    tag
``rout_req_chunk``     6      cmd    chunk index
``rout_req_zero``      1      cmd    send zeros, no slot
``rout_req_slot``      5      cmd    slot holding the unit
``rout_req_release``   1      cmd    release the slot after the packet, else unpin it
``rout_req_first``     3      cmd    first sector
``rout_req_count``     4      cmd    sectors
``rout_done_valid``    1      hdata  pulse: the packet was accepted whole
``rout_done_tag``      7      hdata  tag
``merge_req_valid``    1      cmd    handshake: fill sectors of a slot
``merge_req_ready``    1      hdata  handshake
``merge_req_slot``     5      cmd    slot written
``merge_req_copy``     1      cmd    copy from merge_req_source, else zeros
``merge_req_source``   5      cmd    pinned slot copied from, unpinned after
``merge_req_sectors``  8      cmd    sectors written
``merge_done_valid``   1      hdata  pulse: fill finished
``abort_busy``         1      hdata  a packet is in progress on either stream
=====================  =====  =====  ================================================

=================  =====  =====  ====================================================
signal             width  from   meaning
=================  =====  =====  ====================================================
``credit_avail``   1      buf    a host-write slot can be reserved
``credit_take``    1      hdata  pulse: reserve one host-write slot
``credit_drop``    1      hdata  pulse: return one reservation of a sunk packet
``hsl_valid``      1      buf    a reserved host-write slot is offered
``hsl_slot``       5      buf    offered slot
``hsl_take``       1      hdata  pulse: take the offered slot against one reservation
``rsl_req_valid``  1      cmd    handshake: host-read slot
``rsl_req_ready``  1      buf    handshake
``rsl_rsp_valid``  1      buf    pulse
``rsl_rsp_slot``   5      buf    slot
``crel_valid``     1      cmd    pulse: release a slot
``crel_slot``      5      cmd    slot
``hrel_valid``     1      hdata  pulse: release a slot
``hrel_slot``      5      hdata  slot
``unpin_valid``    1      hdata  pulse: drop one pin
``unpin_slot``     5      hdata  slot
``hbw_valid``      1      hdata  handshake: write a beat
``hbw_ready``      1      buf    handshake
``hbw_slot``       5      hdata  slot
``hbw_beat``       7      hdata  beat
``hbw_data``       256    hdata  data
``hbr_req_valid``  1      hdata  handshake: read a beat
``hbr_req_ready``  1      buf    handshake
``hbr_req_slot``   5      hdata  slot
``hbr_req_beat``   7      hdata  beat
``hbr_rsp_valid``  1      buf    pulse
``hbr_rsp_data``   256    buf    data
=================  =====  =====  ====================================================

Interfaces inside the map path
------------------------------

``miss`` tells the map cache that an operation found its segment on flash or
never written; the operation stays parked. The map cache keeps up to two segment
locks (``slock``): the segment being loaded and the one whose frame is being
written back or relocated. While a lock is held the map engine starts no operation
on that segment and drops any on-chip copy of its directory entry; ``slock_busy``
stays high until every operation that started on the segment before the lock rose
has finished, a held LPN lock on the segment included. ``XCHG_HELD`` and
``UNLOCK`` pass a segment lock. The map cache locks the next frame's segment in
FIFO order at once and waits on ``slock_busy``; it never passes a frame over. The
two locks never name one segment. Under a load lock the map cache reads the
directory entry again and drops the miss when the segment is already cached, so a
segment is loaded once however many operations missed on it. All directory and frame-table writes are made by the map cache under
its lock, through ``mcm``, so the map engine's directory reads never race them.
A directory write names the entry's own 4-byte offset and goes out with strobe
0x0F or 0xF0, so the other entry of the word is neither read nor rewritten. A
frame-table write is a whole word with strobe 0xFF.
The map cache takes its slot, and for a dirty frame its map-stream PPN, before it
locks a segment. If a frame that was clean when chosen is dirty once locked, the
map cache drops the lock, takes a PPN and starts again.
When a lock falls, parked operations on the segment start again. ``dirty`` marks
a frame whose entry write landed; the dirty bits live in the map cache. A segment
whose newest copy sits in a map-stream page that is not yet programmed is loaded
only after a map flush on ``mfl``, and a miss asks for a map flush only then, because
every needless flush pads the open map page. ``seq_take`` takes ``map_seq`` for a map-stream
unit: the unit gets the value of ``map_seq`` in that cycle, and an entry write in
the same cycle gets the next number.

``mrp`` re-places a map unit after a failed map-stream program. The allocator has
already taken the new PPN. Under the segment lock the map cache replaces the
segment's flash copy (directory entry, or the frame's clean copy) when it is
``mrp_req_old`` and answers ``mrp_rsp_ok``; otherwise the position is a pad.

=================  =====  ======  ==============================================================================
signal             width  from    meaning
=================  =====  ======  ==============================================================================
``mrp_req_valid``  1      alloc   handshake: re-place a map unit
``mrp_req_ready``  1      mcache  handshake
``mrp_req_seg``    18     alloc   segment named by the unit
``mrp_req_old``    28     alloc   PPN whose program failed
``mrp_req_new``    28     alloc   PPN taken for the unit
``mrp_rsp_valid``  1      mcache  pulse, in request order
``mrp_rsp_ok``     1      mcache  the flash copy was replaced; else the position is a pad
=================  =====  ======  ==============================================================================

=================  =====  ======  ==============================================================================
signal             width  from    meaning
=================  =====  ======  ==============================================================================
``miss_valid``     1      map     handshake: an operation found its segment on flash or never written
``miss_ready``     1      mcache  handshake
``miss_seg``       18     map     segment
``slock_valid``    2      mcache  level: segment lock n is held
``slock_seg``      36     mcache  segment of lock n in bits 18n+17:18n
``slock_busy``     2      map     an operation that started before lock n rose is still in flight on its segment
``dirty_valid``    1      map     pulse: an entry write landed in a frame
``dirty_frame``    12     map     frame
``seq_take``       1      mcache  pulse: take map_seq for a map unit
``mcm_req_valid``  1      mcache  handshake: map memory work for the cache
``mcm_req_ready``  1      map     handshake
``mcm_req_cmd``    3      mcache  read word, write word or entry, frame to slot, slot to frame, fill frame
``mcm_req_addr``   64     mcache  region (bits 63:62) and byte offset of the word or entry, or of the frame of a move
``mcm_req_data``   64     mcache  frame-table word, directory entry in both halves, or fill value
``mcm_req_slot``   5      mcache  slot of a move
``mcm_rsp_valid``  1      map     pulse, in request order
``mcm_rsp_data``   64     map     word read
``vpcm_valid``     1      mcache  handshake: VPC change for a map unit
``vpcm_ready``     1      map     handshake
``vpcm_inc``       1      mcache  as vpc_inc
``vpcm_inc_sb``    10     mcache  as vpc_inc_sb
``vpcm_dec``       1      mcache  as vpc_dec
``vpcm_dec_sb``    10     mcache  as vpc_dec_sb
=================  =====  ======  ==============================================================================

Interfaces inside the write and flash path
------------------------------------------

``pg`` hands a page to the flash scheduler once all its positions are decided;
pages of one die go in PPN order. The scheduler reads each position's metadata
through ``meta_rd`` as it streams the unit and reports the program's end on
``pg_done``. After a failed program the allocator re-places every non-pad unit of
the page from its slot: a PPN from the same stream first, then a CAS on ``am``
from the failed PPN to the new one, a pad where the CAS loses.

==================  =====  ======  =========================
signal              width  from    meaning
==================  =====  ======  =========================
``pg_req_valid``    1      alloc   handshake: program a page
``pg_req_ready``    1      fsched  handshake
``pg_req_page``     26     alloc   page
``pg_req_slots``    20     alloc   slot of each position
``pg_req_pads``     4      alloc   positions sent as pads
``pg_req_stream``   2      alloc   stream, for priority
``pg_done_valid``   1      fsched  pulse: program finished
``pg_done_page``    26     fsched  page
``pg_done_status``  2      fsched  flash status
``meta_rd_valid``   1      fsched  pulse: read slot metadata
``meta_rd_slot``    5      fsched  slot
``meta_rd_data``    96     alloc   metadata, the cycle after
==================  =====  ======  =========================

Interfaces inside the garbage collector
---------------------------------------

``tbl`` reads and writes superblock table entries in the ``SB_ENTRY`` register
format, and ``free_push`` loads the free FIFO, both while the FTL is disabled.
``gcop`` carries firmware's relocate, release and raw operations. ``vic`` picks a
victim: the named one if firmware gave one, otherwise any superblock of the lowest
non-empty bucket whose count fits ``vic_req_room``, found from the summary bits
and one bitmap word. ``sbu`` ends a victim: freed after its erase with the failed
dies dropped, or parked.

====================  =====  ========  =============================================
signal                width  to        meaning
====================  =====  ========  =============================================
``tbl_req_valid``     1      blk       handshake: superblock table access
``tbl_req_ready``     1      regs      handshake
``tbl_req_write``     1      blk       write, else read
``tbl_req_sb``        10     blk       superblock
``tbl_req_entry``     64     blk       entry in the SB_ENTRY format
``tbl_rsp_valid``     1      regs      pulse
``tbl_rsp_entry``     64     regs      entry read
``free_push_valid``   1      blk       handshake: append to the free FIFO
``free_push_ready``   1      regs      handshake
``free_push_sb``      10     blk       superblock
``free_count``        11     regs, gc  superblocks in the free FIFO
``free_units``        29     gc        units of every superblock in the free FIFO,
                                        a running sum kept on push and pop
``gc_stream_room``    19     gc        from alloc: units left in the GC stream's open
                                        superblock, 0 when none is open
``gcop_req_valid``    1      gc        handshake: relocate, release or raw operation
``gcop_req_ready``    1      regs      handshake
``gcop_req_cmd``      3      gc        RNV_FTL_GCOP_* code
``gcop_req_page``     26     gc        superblock, page and die
``gcop_req_units``    4      gc        units of a raw read or program
``gcop_req_addr``     52     gc        raw buffer, address bits 63:12
``gcop_req_name``     32     gc        metadata name of a raw program
``gcop_done_valid``   1      regs      pulse: operation finished
``gcop_done_status``  2      regs      flash status, or 3 for a refused operation
``gc_evt_valid``      1      regs      pulse: event
``gc_evt_type``       4      regs      event type
``gc_evt_value``      32     regs      event value
``cnt_erase``         1      regs      pulse: one block erased
``gc_active``         1      regs      a victim is being collected
``vic_req_valid``     1      blk       handshake: pick a victim
``vic_req_ready``     1      gc        handshake
``vic_req_named``     1      blk       take vic_req_sb instead of the bucket pick
``vic_req_sb``        10     blk       named superblock
``vic_req_room``      19     blk       largest VPC the GC and map streams can take
``vic_rsp_valid``     1      gc        pulse
``vic_rsp_found``     1      gc        a victim was taken
``vic_rsp_sb``        10     gc        victim
``vic_rsp_vpc``       19     gc        its VPC
``vic_rsp_dies``      16     gc        its good-die mask
``vic_rsp_map``       1      gc        a map superblock
``vic_zero``          1      gc        pulse: the victim VPC reached zero
``sbu_valid``         1      blk       handshake: end of a victim
``sbu_ready``         1      gc        handshake
``sbu_free``          1      blk       erased: free it, else park it
``sbu_sb``            10     blk       superblock
``sbu_dies``          16     blk       dies whose erase failed
====================  =====  ========  =============================================

Ordering and deadlock rules
---------------------------

These hold across units, and every interface above keeps them.

* No LPN lock or segment lock is held while waiting for a PPN, a slot, a
  superblock, a frame or pacing. Every writer takes its PPN first, then locks. A
  position whose unit is abandoned is sent as a pad.
* The map engine keeps operation room for ``gm`` and ``am``, the buffer keeps slot
  reserves for every class, and the superblock manager keeps the reserve
  superblocks for the GC and map streams. Reads, Flush, map misses and GC
  therefore progress while the host floods writes.
* A superblock is erased only after its count reached zero, the scan ended, the
  host, GC and map streams were flushed on ``gfl`` and a read fence on ``gfn`` is
  done. That flush waits only for positions already granted, whose units already
  hold their data, and their map updates draw on the same reserve as the
  collector's own. The flush that a collector short of slots asks for names the
  GC and map streams only.
* A failed page's slots are released only after every re-placement is decided and
  a read fence on ``afn`` is done.
* Per die, programs within a block go out in page order, and a re-placed unit goes
  to a later page.

Latency budget
--------------

The idle Read targets allow 16 cycles from the entry's map data to the flash
read, and 16 cycles from a unit's last flash beat to its first M2H beat. Each unit
keeps its share.

==============================================  =======
step                                            cycles
==============================================  =======
map R beat to ``hm_rsp``                        3
``hm_rsp`` to ``opq_req``                       2
``opq_req`` to ``opq_rsp``                      2
``opq_rsp`` to ``hrd_req`` (slot taken ahead)   3
``hrd_req`` to ``m_flash_cmd_valid``            4
last ``s_axis_fread`` beat to ``hrd_rsp``       3
``hrd_rsp`` to ``rout_req``                     3
``rout_req`` to first ``hbr_req``               2
``hbr_req`` to ``m_axis_m2h_tvalid``            4
==============================================  =======
