FTL design review
=================

The FTL plan was reviewed before any RTL was written by working concrete cases
through it: operations that meet on one LPN, segment or superblock, full buffers
and superblock reserves, errors in mid-operation, and the budgets. Each row gives
the failing case, its severity, the fix in the design and the test or run that
must cover it. Later reviews add rows below these.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20

   * - row
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - With 512-byte LBAs and free superblocks below the urgent watermark, a
       partial Write locked LPN L, merged, and then waited for pacing. GC's
       compare-and-swap on L's only copy in the victim waited on the lock, so the
       pacing accumulator never reached V and nothing was freed. The same loop
       formed at the superblock reserve, and for a re-placement that took its PPN
       inside its compare-and-swap.
     - critical
     - Every writer takes its PPN, passing pacing and the reserve, before it
       locks. GC looks up first, then takes a GC PPN, then compares and swaps. An
       abandoned or lost position is programmed as a pad.
     - ``ftl_partial_victim_urgent_s1``, ``ftl_partial_victim_reserve_s1``,
       ``ftl_replace_victim``
   * - F2
     - Read R's lookup of X was served before Write W's exchange landed, but W's
       write response came back first. The VPC of superblock S reached zero and S
       was erased before R's lookup returned the old PPN, so R read erased or
       reused flash. The same race released a failed page's slots too early.
     - critical
     - Lookups are counted as issued and as retired in two epochs. The erase, and
       the release of a failed page's slots, wait for a read fence that drains
       every lookup issued before it.
     - ``ftl_erase_fence_s1``, ``ftl_prog_fail_reads``
   * - F3
     - With 64-bit metadata at most 36 sequence bits were left, which wrap within
       hours at the write target. A stale copy in a cold superblock then outranks
       a newer one at rebuild.
     - critical
     - 48-bit sequence numbers in 96-bit metadata (name 32, sequence 48, kind 16),
       loaded by firmware through SEQ.
     - ``ftl_seq_top_s1`` (counter started near the top), ``ftl_rebuild_audit``
   * - F4
     - An unmap of L writes nothing to flash, so a rebuild by sequence number finds
       L's old copy and the rebuild audit cannot pass after range operations.
     - minor
     - Firmware logs each range operation with the SEQ value read after it ends,
       and the audit replays the log before it compares. The specification says
       firmware must persist the log.
     - ``ftl_rebuild_range_ops``
   * - F5
     - A victim unit for LPN X lost its data and its LPN together. The
       compare-and-swap on a garbage LPN failed, X kept pointing at the victim,
       the VPC stayed at 1, and GC picked the same victim forever.
     - major
     - The read port reports a metadata status apart from the data status. A unit
       without metadata is skipped with an event naming its PPN. A victim whose
       VPC is not zero after its scan is parked and GC goes on; firmware marks the
       LPN uncorrectable and releases the victim.
     - ``ftl_gc_meta_lost``
   * - F6
     - 2^27 units need 512 MiB of map. The only memory that size is the Host
       Memory Buffer, capped well below it and about 300 cycles away.
     - critical
     - The map lives on flash as 4 KiB segments. Map memory holds the segment
       directory and a FIFO-replaced frame cache. Segments are written by a map
       stream into map superblocks, which are collected like data. Budgets assume
       300 cycles of latency.
     - ``ftl_small_cache_s1``, ``ftl_perf_cache_reach_s1``
   * - F7
     - Slot states, the operation table, the lock table and the stream pipelines
       alone came to about 11,800 flip-flops at the narrowest widths.
     - major
     - Slot and operation payloads sit in 1R1W macros, bucket words are 256 bits,
       and the frame dirty bits sit in a macro.
     - make synth flip-flop count

   * - R1
     - A 512-byte Write to LPN L took L's lock and started its merge read. Twelve
       4 KiB Writes to L then filled the host operations of the map engine while
       they waited for that lock, so the merge's exchange under the held lock
       could not enter, and Reads, GC and range operations on the engine all
       stopped.
     - critical
     - A held lock keeps its operation entry, and the exchange under it and the
       unlock reuse that entry, so they never need a free one. The command front
       end keeps at most 8 locking operations, waiting or held.
     - ``ftl_lock_pileup_s1``
   * - R2
     - A frame whose segment held an LPN lock was either evicted under the lock,
       parking the exchange that owned it, or never evicted while the lock was
       counted as in flight. Passing over busy frames also starved a segment when
       one other segment always had Reads in flight.
     - critical
     - The map cache locks the next frame's segment at once and waits until
       everything in flight on it, held locks included, has finished. The exchange
       and unlock of a held lock pass the segment lock.
     - ``ftl_evict_held_lock_s1``
   * - R3
     - Two operations that missed on the same segment each sent a miss, so the
       segment was loaded into two frames. An exchange that landed in the first
       frame was lost, and that frame's later write-back overwrote the directory.
     - critical
     - Under its load lock the map cache reads the directory entry again and drops
       the miss when the segment is already cached.
     - ``ftl_miss_dup_s1``
   * - R4
     - The map cache's two locks named the same segment: a load of segment S raced
       GC's relocation of S's map unit, wrote the old flash copy as S's clean
       copy, and the victim holding it was erased. A clean eviction later pointed
       the directory at erased flash.
     - critical
     - A segment lock is taken only when the other lock does not hold the same
       segment.
     - ``ftl_gc_map_load_race_s1``
   * - R5
     - A failed map-stream program has to re-place map units, which are named by
       segment and owned by the map cache, but the plan had no port from the
       allocator to the map cache.
     - major
     - A re-placement port (``mrp``) from the allocator to the map cache compares
       and swaps the segment's flash copy under the segment lock.
     - ``ftl_prog_fail_map_s1``
   * - R6
     - The room that a victim must fit had no source. With the reserve at 2 and
       half-die superblocks at the head of the free FIFO, GC took a victim that
       drained the FIFO, and the map stream could then get no superblock.
     - critical
     - The superblock manager keeps the units of the free FIFO as a running sum,
       the allocator reports the units left in the GC stream's open superblock,
       and the room is their sum less one whole superblock held for the map
       stream. No victim fitting the room at the reserve is read-only.
     - ``ftl_reserve_room_s1``
   * - R7
     - After a segment was lost, data superblocks kept counting units that no map
       entry named any more. GC parked them, and firmware's release only returned
       them to their bucket, so they were parked again and their space leaked.
     - major
     - Firmware's release erases a parked superblock whatever its count. The
       automatic path still parks a victim whose count is not zero after its scan.
     - ``ftl_seg_lost_gc_s1``
   * - R8
     - An unmap of L landed, a Write then exchanged L with sequence s, and
       firmware logged the unmap with a later SEQ value, so the rebuild applied
       the unmap over a Write that was done and flushed.
     - major
     - A range operation takes one sequence number at its end (ROP_SEQ), which
       firmware logs, and host Writes into the active range wait until it ends.
     - ``ftl_rebuild_range_race_s1``
   * - R9
     - The buffer answers a read two cycles after the request with no
       backpressure, so with two beat registers the M2H and program data paths ran
       at about half a beat a cycle, below the 200-cycle and 80% budgets.
     - major
     - Each of the two paths has a 4-beat queue. The flip-flop budget stays
       12,000, and the unit allocation was moved to pay for the queues.
     - ``ftl_perf_rand_read_s1``, ``ftl_perf_seq_s1``, make synth
   * - R10
     - An abort came while the FTL was paused with a media command offered. The
       command was never taken and was taken after the controller reset as a stale
       command.
     - major
     - While the abort request is high the command port is ready, a command taken
       then is dropped, and the acknowledge waits until none is offered.
     - ``ftl_abort_paused_s1``
   * - R11
     - Merge fills shared the buffer ports with H2M and M2H, so a 112-beat merge
       held H2M ready low, or opened an M2H gap, for 112 cycles.
     - minor
     - H2M and M2H take priority over merges, and the first-beat check is answered
       within 8 cycles.
     - ``ftl_h2m_gap_merge_s1``
   * - R12
     - An abort padded a position whose merge read was still outstanding, the slot
       was reused, and the late read overwrote it.
     - minor
     - An abandoned position is handed on only after its merge read or fill has
       finished.
     - ``ftl_abort_merge_s1``
   * - R13
     - With IDLE_TIME 0 and a part-filled page the allocator was never idle, so
       PAUSED never rose and firmware could not flush or shut down.
     - minor
     - While paused, once no unit waits for a position, the open pages are padded
       and programmed.
     - ``ftl_pause_open_page_s1``
   * - R14
     - The sequence number was routed to the registers only, though the map cache
       takes numbers for map units, and a take in the same cycle as an entry write
       could hand out one number twice.
     - minor
     - The map cache sees the counter, a take gets the current value and an entry
       write in the same cycle the next one.
     - ``ftl_seq_top_s1``

The bank accesses (1.6 a cycle against 16 banks at the sequential target), the
superblock table accesses per unit, the idle latency stages and the M2H gaps
under round-robin bank arbitration were recomputed and found inside their
budgets. Map operations in flight were recomputed at 100 cycles of latency only;
at 300 cycles and two map reads per lookup they are counted again with the RTL.

The rows from R1 on come from a second review of this specification and the unit
plan, made before the unit RTL was written, by a reviewer who had no part in the
plan. It recounted the map operations in flight at 300 cycles (about 3 host
lookups and 4.5 exchanges in flight against the 12 host operations), the idle
Read stages (14 and 12 cycles against 16 and 16) and the flip-flop allocation,
which held only after the queues of R9 were paid for.

The rows ``ftl_replace_victim``, ``ftl_prog_fail_reads``, ``ftl_rebuild_audit``,
``ftl_rebuild_range_ops`` and ``ftl_gc_meta_lost`` need the failure injection,
range operations and rebuild audit of the testbench, and are not in the FTL test
list yet.
