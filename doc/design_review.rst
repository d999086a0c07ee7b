Design review
=============

The architecture was reviewed before any RTL was written by working concrete
cases through it: operations meeting on one queue, full queues, errors and resets
in mid-operation, and the latency and area budgets. A second review of the plan
added the rows marked S. Each row gives the failing case, its severity, the fix in
the design and what covers it now. "Planned" in the last column means the test is
in the test plan but is not yet in the regression; doc/known_issues.rst lists it.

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
     - qctx unit test (delete finishing at the last post); top-level delete under
       traffic planned
   * - R2
     - A 12 KiB Read with PRP2 at list offset 0xFF0 followed the entry at 0xFF8 as
       a chain pointer, although it was data, and wrote 4 KiB to a wrong address.
     - critical
     - The last entry of a list page is a pointer only when more than one list
       entry remains.
     - prp unit test (list at 0xFF0, 128 KiB at 0xF00, list crossing a page)
   * - R3
     - An FTL packet ending early, or a controller reset mid-packet, left an issued
       AW owing beats, which hung every later write on the single ID.
     - critical
     - Early bursts close with zero-strobe beats, extra beats are dropped up to
       TLAST, both are reported; the FTL finishes a started packet before it
       acknowledges an abort; H2M finishes its packet with filler and sinks the rest.
     - dma unit test (early and late TLAST)
   * - R4
     - SQ 1 on an unreaped 2-entry CQ parked 128 finished commands, so no other SQ
       could get a tag.
     - major
     - Claim grants entries only against free CQ slots not already promised, so a
       full CQ stalls fetch of its own SQs and holds no tags.
     - qctx unit test (claim credit); top-level full-CQ test planned
   * - R5
     - A park list split over two memories lost a tag appended during a drain.
     - critical
     - No longer applies: parking was removed with R4.
     - formal proof of one completion per fetched command (planned)
   * - R6
     - An error response on the last data write of a Read marked the tag after the
       completion had already read it, so the Read completed with success.
     - critical
     - The tag error vector is in flops, set in the cycle the acknowledged count
       advances.
     - tracker unit test (error bit before fence release)
   * - R7
     - A parked firmware completion had nowhere to keep DW0.
     - major
     - No longer applies after R4; DW0 travels with the firmware's request.
     - top-level admin test (Get Features DW0)
   * - R8
     - The CQ id sat in the SQ word, so post waited for the SQ read; with every
       arbiter counted the completion took 13 to 15 cycles.
     - major
     - The CQ id of each SQ is in flops, so post starts with the CQ words.
     - completion-latency measurement planned
   * - R9
     - After the reset input alone, stale read beats arrived as admin commands and
       stale B responses advanced the acknowledged count.
     - major
     - The AXI bridge and FTL ports must share the block's reset; the interface
       specification states it.
     - reset-in-traffic test planned
   * - R10
     - The PRP pool took one entry a cycle, so a 32-entry list stalled the shared
       read channel for 32 cycles.
     - minor
     - A one-beat staging register; the read channel waits only on back-to-back
       list beats.
     - prp unit test (back-to-back list beats)
   * - R11
     - Half-rate streaming behind a registered ready, or a ready path from port to
       port.
     - minor
     - One skid buffer per direction.
     - throughput test and synthesis timing planned
   * - R12
     - A head doorbell re-armed a vector while an entry was posted but not yet
       written, so the message could pass its entry.
     - minor
     - No re-arm; only posted and granted entries count.
     - host model check of every MSI-X message
   * - R13
     - An outstanding Asynchronous Event Request took the only credit of a 2-entry
       admin CQ, so no other admin command was fetched.
     - major
     - Firmware defers the request, returning its credit; its later post takes a
       slot or reports busy.
     - qctx unit test (defer); top-level test planned
   * - S1
     - A Write that the FTL failed early freed its tag while H2M still had reads
       outstanding, so a new Write in the same tag could receive the old data.
     - critical
     - M2H holds the done of a Write until H2M has sent its last beat
       (``h2m_open``); the FTL keeps accepting and discarding the rest.
     - dma unit test (done held while open)
   * - S2
     - A host read error on Write data reached flash as good data, because the
       stream had no error marking.
     - major
     - ``tuser[5]`` on the ``tlast`` beat flags the chunk, and the FTL keeps the
       old data.
     - dma unit test (error flag)
   * - S3
     - CSTS.RDY fell while firmware was still writing an Identify buffer, and a
       create in progress could leave a stale queue valid.
     - major
     - Controller reset also waits for firmware's RESET_ACK, given after it has
       stopped its transfers and queue operations.
     - regs unit test (reset waits for every condition)
   * - S4
     - Deferring a command returned CQ credit but left the CQ blocked, and a CQ
       deleted while blocked stayed blocked when recreated, so fetch stopped.
     - major
     - Defer and create CQ clear the credit-blocked flag.
     - qctx unit test (defer and create unblock)
   * - S5
     - A completion posted before its own consume carried an SQHD that left a
       one-command SQ looking full for good.
     - major
     - The tracker dispatches a command only after the consume covering it has
       been performed.
     - tracker unit test (dispatch waits for consume); SQHD checked by the
       reference model
   * - S6
     - Bus mastering disabled during a Write, then CC.EN cleared, left H2M's packet
       waiting for a read that could never be issued, so the reset never ended.
     - major
     - During a controller reset H2M issues no new read and finishes its packet
       with filler beats flagged as errors.
     - dma unit test (stop with reads not issued)
