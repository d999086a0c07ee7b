Design review
=============

The architecture was reviewed before any RTL was written by working concrete
cases through it: operations meeting on one queue, full queues, errors and resets
in mid-operation, and the latency and area budgets. A second review of the plan
added the rows marked S. The rework of media dispatch and PRP list storage was
reviewed the same way before its RTL was written, by a reviewer who got only the
specification and the reworked plan; its rows are marked D. Row P1 was found by a
protocol model. The media interface rework (chunks on 4 KiB units, H2M on FTL
credits, the Write share of list slots) was reviewed in the same way before its
RTL; its rows are marked C, and row M1 was found by the H2M credit model. Each row gives the failing case, its severity, the fix in
the design and what covers it now: top-level tests by name, unit tests, proofs and
the protocol models.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20

   * - row
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A claim raised an SQ's outstanding count that nothing lowered, and delete SQ
       waited inside the store, so the delete never ended and blocked doorbells and
       posts behind it.
     - critical
     - Post lowers the SQ outstanding count. Delete SQ only marks the queue
       deleting; it finishes at the post that brings the count to zero.
     - ``sq_delete``; qctx unit test (delete finishing at the last post)
   * - R2
     - A 12 KiB Read with PRP2 at list offset 0xFF0 followed the entry at 0xFF8 as
       a chain pointer, although it was data, and wrote 4 KiB to a wrong address.
     - critical
     - The last entry of a list page is a pointer only when more than one list
       entry remains.
     - ``prp_list``, ``corner_prp_pool``; prp unit test
   * - R3
     - An FTL packet ending early, or a controller reset mid-packet, left an issued
       AW owing beats, which hung every later write on the single ID.
     - critical
     - Early bursts close with zero-strobe beats, extra beats are dropped up to
       TLAST, both are reported; the FTL finishes a started packet before it
       acknowledges an abort; H2M finishes its packet with filler and sinks the rest.
     - ``ftl_errors``, ``ctrl_reset``, ``reset_stress``; dma unit test
   * - R4
     - SQ 1 on an unreaped 2-entry CQ parked 128 finished commands, so no other SQ
       could get a tag.
     - major
     - Claim grants entries only against free CQ slots not already promised, so a
       full CQ stalls fetch of its own SQs and holds no tags.
     - ``cq_full``, ``corner_cq_credit``, ``corner_shared_cq_full``
   * - R5
     - A park list split over two memories lost a tag appended during a drain.
     - critical
     - No longer applies: parking was removed with R4.
     - formal proof of one entry per fetched command (``make formal``); the
       reference model's exactly-once check in every top-level test
   * - R6
     - An error response on the last data write of a Read marked the tag after the
       completion had already read it, so the Read completed with success.
     - critical
     - The tag error vector is in flops, set in the cycle the acknowledged count
       advances.
     - ``data_errors`` (write error on Read data at minimum B latency); tracker
       unit test; completion-path model
   * - R7
     - A parked firmware completion had nowhere to keep DW0.
     - major
     - No longer applies after R4; DW0 travels with the firmware's request.
     - ``admin_path``, ``aer_small_cq`` (DW0 checked by the reference model)
   * - R8
     - The CQ id sat in the SQ word, so post waited for the SQ read; with every
       arbiter counted the completion took 13 to 15 cycles.
     - major
     - The CQ id of each SQ is in flops, so post starts with the CQ words.
     - ``perf`` (completion latency when idle)
   * - R9
     - After the reset input alone, stale read beats arrived as admin commands and
       stale B responses advanced the acknowledged count.
     - major
     - The AXI bridge and FTL ports must share the block's reset; the interface
       specification states it.
     - ``hw_reset``, ``reset_stress``
   * - R10
     - The PRP pool took one entry a cycle, so a 32-entry list stalled the shared
       read channel for 32 cycles.
     - minor
     - A one-beat staging register; the read channel waits only on back-to-back
       list beats.
     - ``corner_prp_pool`` (128 KiB back to back); prp unit test
   * - R11
     - Half-rate streaming behind a registered ready, or a ready path from port to
       port.
     - minor
     - One skid buffer per direction.
     - ``perf`` (throughput); ``make synth`` and ``make pnr`` timing
   * - R12
     - A head doorbell re-armed a vector while an entry was posted but not yet
       written, so the message could pass its entry.
     - minor
     - No re-arm; only posted and granted entries count.
     - ``msix``, ``coalesce_time``; the write monitor's check of every message
   * - R13
     - An outstanding Asynchronous Event Request took the only credit of a 2-entry
       admin CQ, so no other admin command was fetched.
     - major
     - Firmware defers the request, returning its credit; its later post takes a
       slot or reports busy.
     - ``aer_small_cq``, ``review_defer_unblocks``
   * - S1
     - A Write that the FTL failed early freed its tag while H2M still had reads
       outstanding, so a new Write in the same tag could receive the old data.
     - critical
     - M2H holds the done of a Write until H2M has sent its last beat
       (``h2m_open``); the FTL keeps accepting and discarding the rest.
     - ``review_early_write_done``, ``ftl_errors``; dma unit test
   * - S2
     - A host read error on Write data reached flash as good data, because the
       stream had no error marking.
     - major
     - ``tuser[5]`` on the ``tlast`` beat flags the chunk, and the FTL keeps the
       old data.
     - ``review_h2m_read_error``
   * - S3
     - CSTS.RDY fell while firmware was still writing an Identify buffer, and a
       create in progress could leave a stale queue valid.
     - major
     - Controller reset also waits for firmware's RESET_ACK, given after it has
       stopped its transfers and queue operations.
     - ``review_reset_waits_fw``; regs unit test
   * - S4
     - Deferring a command returned CQ credit but left the CQ blocked, and a CQ
       deleted while blocked stayed blocked when recreated, so fetch stopped.
     - major
     - Defer and create CQ clear the credit-blocked flag.
     - ``review_defer_unblocks``; qctx unit test
   * - S5
     - A completion posted before its own consume carried an SQHD that left a
       one-command SQ looking full for good.
     - major
     - The tracker dispatches a command only after the consume covering it has
       been performed.
     - ``review_sqhd_covers``; SQHD checked by the reference model in every
       test
   * - S6
     - Bus mastering disabled during a Write, then CC.EN cleared, left H2M's packet
       waiting for a read that could never be issued, so the reset never ended.
     - major
     - During a controller reset H2M issues no new read and finishes its packet
       with filler beats flagged as errors.
     - ``review_bme_then_reset``
   * - G1
     - Named but not worked in the first review: the outcome of an error response
       to an SQ fetch read or to a PRP list read.
     - major
     - A fetch read error is fatal (CSTS.CFS and event 6); a list read error
       completes the command with Data Transfer Error.
     - ``data_errors`` (fetch error); prp unit test (list read error)
   * - G2
     - Named but not worked in the first review: shutdown reaching SHST = 10 while
       Writes are still at the FTL.
     - major
     - SHST becomes 10 only when firmware writes SHUTDOWN_DONE, which it does after
       every outstanding command has completed.
     - ``shutdown``, ``shutdown_writes``
   * - V1
     - Found by the unit test run under Verilator for coverage: M2H forwarded a
       media done once every accepted beat had left its skid buffer, but the last
       beat's upper bytes (or the zero-strobe rest after an early TLAST) still went
       out in the packet's second burst, so the done's fence missed that write.
     - critical
     - A done also waits while the packet in progress has issued its first burst's
       address and not its second.
     - dma unit test (short second segments); the M2H checker's
       ``a_no_write_after_done``
   * - D1
     - A lane write of a short PRP list reads the command word into the tracker's
       shared response register; a firmware read granted before the write-back
       replaced it, so another tag's word was written back over the listed command.
     - critical
     - From a lane write's read until its write-back the store serves no other read.
     - tracker unit test (lane writes beside firmware rereads); ``dispatch_random``
   * - D2
     - With a registered list-free level and a registered pick, a second listed
       command could be loaded before the level fell, breaking the one-list-at-a-time
       rule and the free-slot promise.
     - critical
     - The tracker holds one list credit, returned by a pulse when the listed command
       leaves the walker; no level is used.
     - tracker unit test (list credit); walker checker (one listed command);
       ``dispatch_list_slots``
   * - D3
     - A store or tag-table request accepted by the tracker was dropped by the
       controller-reset clear, and the walker waited for its answer forever after the
       next enable.
     - critical
     - Every accepted request is served and answered, also across the clear.
     - tracker unit test (requests 0 to 5 cycles before a clear); prp unit test;
       ``ctrl_reset_full``
   * - D4
     - With the FTL holding its command ready low, I/O SQs took all 128 tags and an
       admin command was never fetched.
     - critical
     - While a media command waits for dispatch, I/O SQs keep four tags free for the
       admin SQ.
     - sq_fetch and tracker unit tests; ``dispatch_admin_blocked``,
       ``dispatch_admin_reserve``
   * - D5
     - Write data reads whose data the FTL would not take stopped the shared read
       channel, so SQ fetches and list reads stopped behind them.
     - critical
     - H2M starts a chunk's reads only when no chunk of its own is unsent and the FTL
       shows stream room; the FTL then takes the packet with bounded stalls
       (specified).
     - dma unit test (chunk start rule); ``dispatch_h2m_blocked``; FTL model check of
       the rule
   * - D6
     - A Read packet paused mid-way held the single write ID, and CQ entries and
       MSI-X messages behind it.
     - major
     - Specified: the FTL sends a started packet with gaps of at most 16 cycles.
     - FTL model (obeys the bound in every test)
   * - D7
     - An early Write done was held until the Write's data left; with many Writes
       pending that could be long, and every later done waited behind it.
     - major
     - M2H names the held done's Write and H2M starts it next.
     - dma unit test; ``review_early_write_done``
   * - D8
     - A rejection waited behind a media command that waited for the FTL.
     - major
     - Rejections have their own register, fed by the check stage and the list path.
     - prp unit test; ``check_table``
   * - D9
     - The tag check made at the M2H state machine came late: a first beat in the
       cycle of its command transfer passed, and a done taken while the packet sat in
       the skid buffer dropped the packet.
     - major
     - The tag is checked when the first beat is accepted at the port and a drop bit
       travels with the packet; a done waits for a packet of its tag open at the
       port.
     - dma unit test (done and first beat in one cycle); ``dispatch_ftl_faults``
   * - D10
     - A dropped done or packet for a tag not at the FTL set the error bit of the
       (reused) tag, so an innocent command completed with Data Transfer Error.
     - major
     - Only faults of a tag at the FTL set its error bit; every fault is logged.
     - dma unit test; ``dispatch_ftl_faults``
   * - D11
     - A change of LBADS between fetch and check made tracker and walker class a
       command differently.
     - minor
     - The tracker's class travels with the command and the walker rejects a mismatch
       with Invalid Field; specified.
     - prp unit test (class mismatch); tracker unit test (classification corners)
   * - D12
     - The flop estimate of the plan left items out.
     - minor
     - Estimate corrected; the synthesized count is the figure that counts.
     - ``make synth``
   * - D13
     - One listed command at a time limits listed throughput under long host latency.
     - minor
     - Accepted and listed in the known issues.
     - known issues
   * - P1
     - Found by the ring protocol model after the dispatch rework: an SQ fetch read
       that failed on its second entry left its first entry in the dispatch queue
       with no consume, and the next read's consume released that entry in place of
       its own, so a command completed with an SQHD that did not cover it.
     - critical
     - A fetch read error stops the dispatch queue until the controller reset.
     - ``fatal_fetch_two_reads``; ring model seeded fault ``release_after_fatal``
   * - C1
     - A chunk's start was decided and its credit taken while the read unit was
       busy with a fetch; a controller reset then withdrew the read request, no
       packet followed, and the FTL waited for a packet against that credit. Each
       such reset leaked one credit until Write data stopped.
     - critical
     - A chunk is started, and uses its credit, when its first read is accepted. A
       withdrawn read costs no credit; a chunk whose second read was withdrawn
       ends with flagged filler.
     - dma unit test (stop 0 to 3 cycles after the start with the read port busy,
       credit counts compared); ``credit_reset``; H2M credit model
   * - C2
     - With twelve chunks started, an FTL that followed the old abort wording
       stopped taking H2M after the packet in progress, so the other credited
       packets held the shared read channel and the controller reset never ended.
     - major
     - The FTL takes H2M under the 16-cycle rule before, during and after the
       abort; specified.
     - ``ctrl_reset_full``, ``credit_reset``; H2M credit model
   * - C3
     - The count of list slots held by Writes was kept in the tracker, which never
       sees a slot freed after a list failure, so four Writes with bad list
       entries blocked every later long Write.
     - major
     - The walker keeps a Write bit per slot and clears it on every free, and
       sends a registered slot-ok level to the pick; a checker ties the count to
       the bits.
     - prp unit test (six failing long Writes, then four that must dispatch)
   * - C4
     - The chunk count of a zero-length tag underflowed, so an FTL packet naming a
       Flush tag passed the range check and wrote host memory.
     - major
     - A chunk is outside its command when its first byte is not below the length,
       which rejects every chunk of a Flush.
     - dma unit test (Flush-tag packets); ``dispatch_ftl_faults``
   * - C5
     - The unit offset was computed from the live LBADS, so a write of NS_CFG
       between check and transfer cut a waiting Write on the wrong units.
     - major
     - The offset is taken at the check with the LBADS that sized the command and
       kept with the tag.
     - prp unit test (LBADS changed while commands wait); ``lba512_offsets``
   * - C6
     - An early error done of a long Write closed the done port while the FTL
       waited for dones before granting credits, so no command could finish.
     - major
     - The FTL grants credits without waiting for a done or for M2H, and credits
       the rest of a failed Write; specified.
     - ``ftl_errors``; H2M credit model (early and held dones)
   * - C7
     - With 16 data reads outstanding and a host that returns IDs in request
       order, a fetch or list read can wait behind 2,048 data beats, about 35,000
       cycles with the slowest FTL the stream rule allows.
     - major
     - Not changed: 16 reads outstanding is a requirement and a tighter FTL stall
       bound would be a duty a banked buffer cannot promise. Listed as a weakness.
     - known issues
   * - C8
     - The filler packet of a failed resolution took no credit, so the FTL's count
       fell below the block's.
     - minor
     - The filler waits for and uses a credit like any chunk; the checker counts
       packets against credits.
     - dma unit test; H2M checker
   * - C9
     - The plan's 16-place read queue cost about 460 flip-flops.
     - minor
     - An 8-place queue of 16-bit chunk records, at most two reads each; 97 flip-
       flops more than release 1.0 in all.
     - ``make synth``
   * - C10
     - The plan left out the wider stream user fields and the documents and
       checkers that still stated the old start rule.
     - minor
     - Ports, documents and checkers updated.
     - lint; dma unit test
   * - C11
     - A throughput row whose FTL model granted credits at a random rate would
       fail by construction below one credit per chunk time.
     - minor
     - Throughput rows grant whenever fewer than 32 are outstanding.
     - ``perf_pcie_wr``, ``perf_pcie_wr_128k``
   * - M1
     - Found by the H2M credit model: a controller reset that ended once the FTL
       acknowledged and every host read and write had its response could clear a
       started chunk still waiting in the stream buffer, losing its credit.
     - major
     - The reset also waits until every started Write chunk has left on the
       stream; specified (the RTL already waited on the H2M idle report).
     - H2M credit model seeded fault; ``ctrl_reset_full``
