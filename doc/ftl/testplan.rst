FTL test plan
=============

The FTL testbench drives ``rnv_ftl_top`` only through its ports and checks it
against a logical disk, written from the FTL's interface specification and
Rottnest-NVMe's media interface, not from the RTL. Every test is a task in
``tb_ftl_top``, selected with ``+TEST=name`` and seeded by the simulator seed.
Each test prints its progress, its measured figures with their targets, the
cover points it reached, and exactly one closing line ``N passed, M failed``. A
failed check or the cycle watchdog (``+MAX_CYCLES``, 3,000,000 cycles unless the
row sets more) makes the run fail. A wait for outstanding dones also fails after
1,000,000 cycles and then reports whether the last ones came later. The FUA and
abort rows below wait 100,000 to 200,000 cycles instead and then end at once, and
``ftl_fua_random`` ends 50,000 cycles after its last done once an H2M stall has
failed it, so that a hang does not fill the log with assertion failures.

You run the rows of ``dv/ftl/test_list.txt`` with the regression runner, with the
simulator command in ``SIM_TEMPLATE`` as ``make test`` sets it::

    python3 dv/run_tests.py --build build/ftl --jobs 4 dv/ftl/test_list.txt

Testbench
---------

================  ======================================================================
model             what it does and checks
================  ======================================================================
media driver      Plays Rottnest-NVMe's side of the media interface. It offers media
                  commands on free tags with random gaps and keeps up to 128 at the
                  FTL. It counts H2M credits, starts a chunk only on a credit held
                  before that cycle, keeps up to four started chunks ahead of their
                  packets, and sends each Write's chunks in order, Writes picked at
                  random among the first four, with random gaps inside packets. A Write
                  whose done is held goes next. It holds ``m_media_done_ready`` low for
                  a Write until its last chunk has left H2M and for a Read while one of
                  its packets is in progress. It checks that the credits outstanding
                  never exceed 32, that ``tready`` is low for at most 16 cycles at a
                  time while a beat is offered, that an M2H packet names a Read at the
                  FTL and a chunk of it not yet sent, has the chunk's beat count, keeps
                  ``tid`` and ``tuser`` and has ``tvalid`` low for at most 16 cycles at
                  a time after its first beat, that every offered beat and done is held
                  until taken, that a done names a tag at the FTL, that a Read's done
                  follows every chunk, and each done's status. A test can hold back
                  every chunk start but one tag's, have chunks start from the newest
                  Write or from any Write at the FTL, and close the done port.

                  It raises ``media_abort_req`` at a cycle the test chooses, or a set
                  number of cycles after a chosen port event (a command offered or
                  transferred, an H2M beat, the first beat of an H2M packet, the last
                  beat of an M2H packet, or a done offered). With no delay after a
                  command offer, the request rises in the offer's first cycle. It
                  offers no new command until the acknowledge falls and every started
                  chunk of a dropped Write has left, as the host block's controller
                  reset does. Every tag at the FTL in
                  the request's first cycle and every command taken while the request
                  is high is dropped. Started chunks of dropped Writes finish as
                  flagged filler, and dones are taken and discarded from the
                  request's second cycle on, or later if the test asks. It checks that
                  no done is taken in the request's first cycle, that
                  ``s_media_cmd_ready`` is high from the second, that a discarded done
                  names a tag held at the request, that the acknowledge rises only on
                  a request with no command or done offered and no M2H packet in
                  progress, that no done or M2H packet begins while it is high, and
                  that it falls only after the request.
map memory        Sparse 64-bit memory behind an AXI4 slave with random ready, random
                  read latency (300 cycles fixed for the budgets), read data in order
                  per ID with beats of different IDs interleaved, and writes that land
                  after a random delay, in the order they were accepted, each with its
                  B after it lands. A read takes its data a few cycles after its AR,
                  after every earlier write of its own ID has landed but ahead of
                  earlier writes of other IDs. In ``ftl_erase_fence_s1`` and on some
                  random seeds it may also pass earlier writes of its own ID that have
                  no B yet, which the specification allows. It checks INCR bursts of
                  8-byte beats, aligned addresses, no 4 KiB crossing, single beats on
                  ID 0, 64-beat bursts on 512-byte boundaries on ID 1, WLAST, and that
                  AR, AW and W are held until taken. It follows the layout registers
                  that firmware writes and checks that every ID 0 access falls in the
                  directory, the frame table or the frames and every ID 1 burst in the
                  frames or a raw buffer, that a directory or map entry write has
                  strobe 0x0F or 0xF0 and a frame-table write strobe 0xFF, and that no
                  directory write passes the last segment.
NAND back end     Dies that run their operations in the order accepted, each after a
                  random array time (zero for the budgets). It stores every programmed
                  unit's data and 96-bit metadata and the erased or programmed state of
                  every page. It checks that an id is not reused in flight, that no die
                  gets a third operation, that the geometry and the good-die masks are
                  kept (no operation on a factory-bad block), that a block is programmed
                  page by page from page 0 onto erased pages, that program data packets
                  come in the order the programs were accepted with their id and unit,
                  128 beats each, and that metadata has a known kind, an LPN inside the
                  capacity and a sequence number at or above the loaded start. Reads
                  return the stored data and metadata with status clean, or ones with
                  status erased. Error injection is left for the failure tests.
firmware model    Brings the FTL up through its registers: geometry, good dies, every
                  superblock entry, the free list in order, map memory bases and
                  frames, watermarks, idle time, the sequence start and enable, and
                  reads back what the tests rely on. A test can start from a drive that
                  is already written: the testbench then places data units, their map
                  segments and pads straight into flash, loads those superblocks as
                  CLOSED with their VPCs and points the directory at the segments, as
                  firmware does after a power loss. The model pauses the FTL and waits
                  for FTL_STATUS.PAUSED, runs flush-all, names victims with GCOP
                  relocate, samples FREE_COUNT, reads the superblock table for the
                  audits, and at the end of a test drains the event log (any event
                  fails a main-path test), checks FATAL and READ_ONLY, and compares
                  CNT_HOST_WRITE and CNT_ERASES with what the models saw.
logical disk      Keeps, for every 512-byte sector, the Writes a Read may still see:
                  the last Write that finished before the Read was accepted and every
                  Write that overlapped the Read. Every Write's data is a pattern of
                  its token and the sector number, so a sector read back names the
                  Write it came from. Reads are checked sector by sector at the end of
                  each packet. Unwritten sectors read as zeros.
================  ======================================================================

The units' bound checkers are compiled with every test, so their concurrent
assertions run throughout and a failed assertion fails the row.

Durability is checked at each done: a FUA Write, and every Write finished before
a Flush was accepted, must have a programmed copy of every unit holding its data
or a later Write's. At every good Flush done the check covers every LPN written
before the Flush was accepted, including those an earlier Flush already covered.
A copy whose block has an erase in flight counts as lost.

Audits
------

At a quiesce point the test waits for every done, pauses the FTL until it
reports idle, and runs flush-all, so that every stream and every dirty frame is
on flash. The audit then checks the following and settles each sector of the
logical disk to the data found.

* Every segment's directory entry is NEVER_WRITTEN, a frame whose frame-table
  entry names the segment and whose clean copy is a programmed map unit of that
  segment, or the PPN of a programmed map unit of that segment.
* Every LPN's entry is UNMAPPED, with zeros allowed for every sector, or the PPN of
  a programmed data unit whose metadata names the LPN and whose sectors each hold
  data the logical disk allows. No two LPNs share a PPN.
* Every superblock's VPC from the superblock table equals the recount of data and
  map units above.
* The free count equals the superblocks in the free state, and every free
  superblock is erased on every good die.

Tests
-----

=================================  ===================================================================
row                                what it does
=================================  ===================================================================
``ftl_lba512_s1``                  512-byte LBAs: sequential 4 KiB Writes and Reads, then 300 random
                                   commands from 512 bytes to 128 KiB, audit, read back.
``ftl_lba4k_s1``                   The same with 4 KiB LBAs.
``ftl_partial_offsets_s1``         A Write at every sector offset and length inside a unit, once
                                   over units on flash and once over unmapped units, read back
                                   before and after an audit.
``ftl_partial_pair_s1``            Two Writes to disjoint sectors of one unit in flight together, 32
                                   units at a time, three rounds.
``ftl_read_buffer_s1``             Reads right after their Writes finish with programs taking 6,000
                                   to 8,000 cycles, so the data sits in slots or is being programmed.
``ftl_flush_half_s1``              Flush after two or three units of a page, with the idle time far
                                   beyond the test. The Flush's done needs the units on flash and a
                                   pad programmed.
``ftl_fua_s1``                     FUA Writes of 512 bytes to 128 KiB among plain Writes.
``ftl_idle_pad_s1``                One unit written, then the host idle for three idle times; the unit
                                   must be on flash with pads.
``ftl_unmapped_s1``                Reads of never-written LBAs and of unwritten sectors next to
                                   written ones return zeros.
``ftl_small_cache_s1``             Two frames over six segments: misses, dirty write-backs, loads,
                                   and map superblocks filled and collected.
``ftl_gc_overwrite_s1``            A small drive three quarters full. Each round names a full
                                   superblock with GCOP relocate and overwrites and reads its LPNs
                                   while GC moves them. The test counts the Writes to the victim's
                                   units accepted between the relocate and the erase, and fails if
                                   none did.
``ftl_erase_fence_s1``             A superblock is left with one valid unit and named as the victim
                                   while Reads of that unit stream in and the host rewrites it now
                                   and then. Map reads take 250 to 350 cycles and may be served
                                   ahead of any write not yet acknowledged, and erases take 20 to 60
                                   cycles (review finding F2). A round counts when a Read of the
                                   unit was in flight across the erase, and four of eight must.
``ftl_partial_victim_urgent_s1``   512-byte Writes into every unit whose only copy is in the
                                   named victim, and into random units, on a full drive below the
                                   urgent watermark (F1). The sampled free count must fall below
                                   URGENT, and some Write must reach the victim before its erase.
``ftl_partial_victim_reserve_s1``  The same with GC starting only at the reserve, so the host
                                   stream waits there; the free count must reach RESERVE (F1).
``ftl_bad_dies_s1``                Superblocks with one, two and four factory-bad dies, written and
                                   collected.
``ftl_seq_top_s1``                 Sequence counter loaded at 0xFFFF_FFFF_F000: every unit's sequence
                                   lies above the start and rises for each LPN (F3).
``ftl_cmd_checks_s1``              Reads, Writes and Flushes naming other namespaces, a Flush for all
                                   namespaces, and ranges that end on or pass the last LBA.
``ftl_random_s1`` to ``_s3``       Reads, Writes (one in twenty with FUA) and Flushes of 512 bytes to
                                   128 KiB over a small drive three quarters full, three rounds of
                                   250 commands, each followed by an audit.
``ftl_fua_ninth_s1``               Eight 4 KiB FUA Writes to different LPNs are taken with their data
                                   held back and credits in hand. A ninth is offered and must wait on
                                   the port until the first done of the eight is offered. If it is
                                   taken earlier, that fails the row, and its chunk starts first.
                                   Every H2M beat must be taken within 16 cycles, and all nine must
                                   finish and read back.
``ftl_fua_bound_s1``               Eight FUA Writes held as above. Writes and Reads offered beside
                                   them must be taken, and Flushes and FUA Writes offered behind them
                                   must wait on the port, the first until the first done of the eight
                                   is offered. The held Writes get their data one at a time, and
                                   every command must finish.
``ftl_fua_random_s1`` and ``_s2``  Reads, Writes, FUA Writes and Flushes (35% FUA, 15% Flush) of
                                   512 bytes to 32 KiB with programs of 1,000 to 3,000 cycles, over a
                                   small drive three quarters full, so that GC runs. Chunks start from
                                   any Write at the FTL. Eight Flush or FUA commands must be in flight
                                   at some point. Two rounds of 400 commands, each followed by an
                                   audit.
``ftl_abort_done_s1``              A 4 KiB Read with the done port closed, then the abort request
                                   raised 1 to 24 cycles after its last M2H beat, over a written, an
                                   unmapped and a flushed unit. For the flushed unit the done port
                                   stays closed for 12 cycles of the request. The request must rise
                                   in the cycle a done rises at least once. Then an abort with a Read offered under
                                   PAUSE, which must be taken and dropped, and one with 16 KiB Writes
                                   mid-packet, after which CNT_HOST_WRITE may have risen by at most
                                   the dropped units. Writes and Reads afterwards, with an audit.
``ftl_abort_random_s1``, ``_s2``   300 rounds of 3 to 18 Reads, Writes (one in ten with FUA) and
                                   Flushes of up to four units on tags 0 to 11, over the last 192
                                   units of a 1,024-unit drive and past its end. Each round raises
                                   the request 0 to 30 cycles (half the time 0 to 6) after a port
                                   event drawn at random, with random H2M read latency, time the
                                   request stays high, done hold and ready rates. After each abort
                                   the handshake must finish, no done may name a dropped tag, no good
                                   Write done may be offered before every chunk of the Write has
                                   arrived, and every later command must
                                   finish with the right status and data. Every 50 rounds and at the
                                   end the drive is audited, CNT_HOST_WRITE must lie between the good
                                   Writes' units and those plus the dropped Writes' units, no event
                                   may be logged, and the window is read back. Every trigger must
                                   fire, and every tag must be dropped by at least two aborts.
``ftl_abort_chunk_s1``, ``_s2``    A 4 KiB Write on a tag that carried a completed Write, with an
                                   abort in between, takes its first H2M beat two cycles after its
                                   transfer while the request rises one to three cycles after it. Then
                                   a sweep of the request from 0 to 23 cycles after a Write's
                                   transfer, in range and out of range, repeated so every tag used
                                   meets both epoch parities, and the first command on fresh tags
                                   aborted at every offset. No done may name a dropped tag, no beat of
                                   a dropped Write may reach a program, and later commands, an audit,
                                   CNT_HOST_WRITE and a read-back must all be right.
``ftl_abort_late_s1``              945 Writes dropped 0 to 8 cycles after their transfer, on tags with
                                   five histories (a done Write or Read, a Write dropped early or late,
                                   or none) and 0 to 2 empty aborts before, while the media driver
                                   holds the first beat of the started chunk 0 to 20 cycles and its
                                   last beat 150 cycles, so the packet ends after the request falls.
                                   The test fails unless such packets were seen at every offset from
                                   1 to 8. No done may name a dropped tag for three times the slowest
                                   Write afterwards, and the audit, CNT_HOST_WRITE and a read-back
                                   must be right.
``ftl_first_unit_s1``              The first command after bring-up of a 128-unit drive with 4 frames
                                   is a 4 KiB Read of LPN 0, whose segment is NEVER_WRITTEN. It must
                                   return zeros with status 0. A Write of the unit and a Read back
                                   follow.
``ftl_first_write_s1``             The same drive with a 4 KiB Write of LPN 0 as the first command.
``ftl_loaded_gc_s1``               A drive loaded with 16 valid units in superblock 0 and the map
                                   unit in superblock 1, with 8 free superblocks at GC's start mark.
                                   Both must be erased and freed with one erase each, GC_ACTIVE must
                                   clear, and the data must read back.
``ftl_flush_gc_s1``, ``_s2``       Random Reads, Writes and Flushes over a 64-unit drive with 14
                                   superblocks and GC marks 5, 7, 4 and 3. Each Flush is followed by
                                   Writes to the LPNs of the full superblock holding the fewest, so
                                   that they overtake data the Flush covers while GC erases it.
``ftl_*_macros_s1``                The test of the row of the same name without ``_macros``, built on
                                   the simulation models of the SRAM macros (``dv/ftl/tb_macros.f``).
                                   The models drive their read data undefined in every cycle that
                                   follows no read, so these rows fail where a unit uses read data
                                   later than the cycle after its read.
``ftl_gcop_raw_s1``                GCOP_STATUS after reset and bring-up, a raw program of a firmware
                                   superblock page with three units and a pad, raw reads of it and a
                                   raw erase, refusals of raw operations on other superblocks while
                                   enabled, and a raw read and erase while disabled.
``ftl_event_log_s1``               Twelve mapped units wiped from flash behind the FTL and read one at
                                   a time: eight ERASED_READ events in order with OVERFLOW on the
                                   first, then drained, refilled and drained again.
``ftl_flush_queue_s1``             Twelve Flushes and four FUA Writes offered at once over an open
                                   page with programs of 6,000 cycles, four rounds; at least eight
                                   are in flight and every one completes.
``ftl_pick_stress_s1``, ``_s2``    512-byte LBAs over four segments with three frames and programs
                                   of 1,500 to 3,000 cycles, in four phases. Short Reads of six LPNs
                                   and of the pairs they form, while the same LPNs are written one
                                   Write at a time, with a Read of each unit as soon as its Write is
                                   done and of every unit after each Flush (at least ten of each
                                   kind must find the data in a slot and on flash). Partial Writes
                                   in flight together on disjoint sectors, full and partial Writes
                                   overlapping, and Writes across a unit boundary beside partial
                                   Writes of both units, each round read back. Then map reads of 250
                                   to 900 cycles that may pass unacknowledged writes, with map and
                                   M2H ready changing every 100 to 1,500 cycles between calm, stalled
                                   and random, where at least eight map entry reads must be
                                   outstanding at once. Last, four rounds of 200 commands offered at
                                   once. Audits after the partial Writes and at the end.
``ftl_pick_tags_s1``               200 Reads of 4 KiB offered at once, twice, with map reads of 300
                                   cycles. The specification holds only Flushes and FUA Writes on the
                                   port while the FTL is enabled and not paused, so all 128 tags
                                   must be at the FTL at once.
=================================  ===================================================================

The unit-test list has macro rows too: ``ftl_map_macros_s1`` and
``ftl_map_mcache_macros_s1`` for the map path, and ``ftl_blk_macros_s1``, the only
row that reaches banks 1 to 3 of the superblock table, because no top-level test
has more than 256 superblocks.

Budgets
-------

Each budget row prints its figure with the target, and a missed target fails
the row. The set-ups remove every stall of the models, so the FTL alone sets the
pace.

===============================  ===========================================  ==================
row                              set-up                                       target
===============================  ===========================================  ==================
``ftl_perf_rand_read_s1``        8 dies, zero-latency flash, map reads of     at most 200 cycles
                                 300 cycles, segments resident, 20,000        per completion
                                 random 4 KiB Reads at 128 tags
``ftl_perf_rand_write_s1``       the same with 4 KiB Writes, no GC            at most 200 cycles
                                                                              per completion
``ftl_perf_cache_reach_s1``      two frames, 4,000 Reads over four times      printed, with the
                                 their reach; the miss rate is segment        miss rate
                                 loads per Read
``ftl_perf_seq_s1``              128 KiB sequential Writes, then Reads        at least 0.8 beats
                                                                              per cycle
``ftl_perf_idle_lat_s1``         one Read at a time on an idle FTL            16 cycles each
``ftl_steady_s1``                4 KiB random Writes over a full small drive  free superblocks
                                 until every superblock not open for writing  never below the
                                 was erased twice, free count polled every    reserve, no data
                                 2,000 cycles                                 lost, write
                                                                              amplification
                                                                              printed
===============================  ===========================================  ==================

The idle latencies are taken from the cycle the map memory returns the beat
holding the entry to the cycle the flash read is offered, and from the last beat
of the unit on the read-data port to the first M2H beat offered.

Not yet covered
---------------

Failure handling (program, erase and uncorrectable read failures, map memory
errors, read-only), a media abort under GC or FUA work, the firmware range
operations, relocate and release, the rebuild audit after a flush-all and the system test with
Rottnest-NVMe have no rows yet.
