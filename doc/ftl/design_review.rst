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

The bank accesses (1.6 a cycle against 16 banks at the sequential target), the
superblock table accesses per unit, the idle latency stages and the M2H gaps
under round-robin bank arbitration were recomputed and found inside their
budgets. Map operations in flight were recomputed at 100 cycles of latency only;
at 300 cycles and two map reads per lookup they are counted again with the RTL.

The rows ``ftl_replace_victim``, ``ftl_prog_fail_reads``, ``ftl_rebuild_audit``,
``ftl_rebuild_range_ops`` and ``ftl_gc_meta_lost`` need the failure injection,
range operations and rebuild audit of the testbench, and are not in the FTL test
list yet.
