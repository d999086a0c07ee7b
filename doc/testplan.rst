Top-level test plan
===================

The top-level testbench drives Rottnest-NVMe only through its ports and checks
it against one transaction-level reference model, written from the interface
specification and not from the RTL. Every test is a sequence in ``tb_top``,
selected with ``+TEST=name`` and seeded by the simulator seed. Each test prints
its progress, a list of the cover points it reached, and exactly one closing
line ``N passed, M failed``. A failed check, a failed assertion or the cycle
watchdog (``+MAX_CYCLES``, 2,000,000 cycles by default and 8,000,000 for
``perf``) makes the run fail.

The regression rows are in the top-level test list beside the unit-test list. A
row with the word ``random-init`` starts the design from a random initial state
instead of unknown values (``four_slot``, ``random_rw`` and ``reset_stress`` have
such rows). A row whose name ends in ``_macros_s1`` builds the design on the
simulation models of the SRAM macros (``dv/tb/tb_macros.f``) instead of the
behavioural wrappers. The models drive their read data undefined in every cycle
that follows no read, so these rows fail where a unit uses read data later than
the cycle after its read. Together they use every macro of the block.

Testbench
---------

=================  ======================================================================
model              what it does and checks
=================  ======================================================================
host memory        Sparse byte memory of 4 KiB pages behind an AXI4 slave. AR, AW and W
                   ready are random, read data has a random latency and comes in order
                   per ID with beats of different IDs interleaved, and B has a random
                   latency. Pages can be marked to answer SLVERR on reads or writes.
                   It checks INCR bursts of 32-byte beats, no 4 KiB crossing, write ID 0,
                   WLAST on the last beat, at most 16 writes unacknowledged and at most
                   16 data reads outstanding.
host driver        Enables the controller, programs the MSI-X table, creates and deletes
                   queues through the admin queue, writes SQ entries and PRP lists into
                   host memory, rings tail doorbells in batches, consumes every CQ by
                   phase only, and releases slots in batches, sometimes a whole ring at
                   once. CIDs are unique per SQ among outstanding commands.
write monitor      Sees every host write in arrival order. A CQ write must go to the next
                   slot of its CQ, to a slot the host has released (at most size - 1
                   entries unreleased), with P equal to the pass parity, SQID and CID of
                   an outstanding command of an SQ on that CQ, an SQHD that has passed
                   the command's slot, DW1 zero, one beat and a 16-byte strobe. A data
                   write must fall inside the PRP range of an outstanding Read whose
                   entry is not yet written. An MSI-X write must match a vector's address
                   and data, must follow at least one entry of that vector since its last
                   message or the one before, and must not come while the vector or the
                   function is masked. No write may come once the host has read CSTS.RDY
                   as 0. The dispatch tests also compare every Read data byte written
                   with the media byte at its offset.
FTL model          Accepts media commands with random backpressure and checks each
                   against the reference model (opcode, NSID, SLBA, CDW12 to CDW15,
                   length, tag not busy). It cuts every command into chunks on 4 KiB
                   units from SLBA and LBADS, so the first and last chunk can be
                   short. It streams Read chunks in random order, interleaving tags at
                   packet boundaries with random gaps, and checks every Write chunk's
                   index (``tuser[5:0]``), beat count, order and bytes against the host
                   buffer, and its flag (``tuser[6]``). It gives dones out of order,
                   can fail commands, give an early Write done, or end a Read packet
                   one beat early or late, and runs the abort handshake. It grants H2M
                   credits at a set rate, never more than 32 outstanding, counts them as
                   the block sees them (kept across a controller reset, cleared by
                   ``rst``), and fails a packet whose first beat arrives with none
                   outstanding. A test can stop the credits, grant a set number, hold
                   ``m_media_cmd_ready`` or the dones low, start random holds of up to
                   thousands of cycles on each (an H2M hold stops the credits), release held dones
                   back to back, or freeze every accepted command (no data, no done). It
                   counts the commands at the FTL and keeps the largest count. It can
                   inject a packet or a done naming a chosen tag, or the tag of the done
                   it has just had taken, and predicts one FTL_PROTOCOL event for each
                   when its first beat or the done is taken. A fault packet taken while
                   its tag is at the FTL, with no done of that tag taken in the same
                   cycle, gives the command Data Transfer Error. While a fault names a
                   tag, the model takes no media command of that tag, so the tag stays
                   away from the FTL. Faults wait while CC.EN is cleared, and one taken
                   then fails the test, because a controller reset logs no event.
                   It takes every offered H2M beat with ``tready`` low for at most 16
                   cycles at a time, inside and between packets. Inside an M2H packet,
                   ``tvalid`` is low for at most 16 cycles at a time after the first
                   beat. While the done of a Write with data still to send is held, the
                   next new Write on H2M must be that one, after at most three others
                   already chosen. A Read's done is queued only after the last beat of
                   every chunk of the Read.
firmware model     Serves the event log and the mailbox through the firmware slave:
                   ENABLE, SHUTDOWN and CTRL_RESET, queue create and delete by queue
                   operations, Identify (a 4 KiB pattern written into host memory),
                   Get and Set Features, a deferred Asynchronous Event Request posted on
                   an invalid doorbell, and Invalid Command Opcode for everything else.
                   It fails the test if it writes NS_CFG while an I/O Read or Write is
                   outstanding, unless the test expects the Invalid Field that may follow.
                   It checks that every mailbox command is outstanding, offered once,
                   not a media command, and carries the 16 dwords the host wrote. When
                   idle it waits for ``fw_irq`` and polls only every 1,024 cycles. After
                   one in ten FW_IRQ_STATUS reads with a bit set it disables some pending
                   bits in FW_IRQ_ENABLE, reads the status twice and enables both again.
interrupt monitor  Compares ``fw_irq`` with every FW_IRQ_STATUS read and the enable last
                   written: the OR of status AND enable must appear on ``fw_irq`` in some
                   cycle from the AR handshake to the first RVALID cycle. When a status
                   read shows no enabled bit, ``fw_irq`` must have stayed low since the
                   later of the previous such read and the last pop or enable write.
                   ``fw_irq`` must rise after each change of CC.EN and after each SQ fetch
                   that carries a mailbox command (see the decisions below). FW_IRQ_ENABLE
                   must read back as written. A test fails if no status read expected
                   ``fw_irq`` high or ``fw_irq`` never rose.
H2M monitor        Checks every byte of every H2M packet against host memory and the ID 2
                   reads accepted on ``m_axi`` for the same command: a byte whose read was
                   issued carries the host data, and any other byte is zero, may only
                   appear during a controller reset, and needs ``tuser[6]``. Bytes of a
                   beat that answered SLVERR are not compared, and a chunk with such a
                   beat and no filler is checked only for its flag. A Write's chunk
                   counts as started at the first ID 2 read of a beat that holds bytes of
                   that chunk and of no other. The chunks started since ``rst`` must
                   never outnumber the credits granted before that cycle.
reference model    Predicts each command's completion: status from the check table, the
                   FTL's status, injected data errors or the admin rules, DW0, and that
                   SQHD lies between the last known head and the tail doorbell and has
                   passed the command's slot. It predicts every data byte: a Write chunk
                   equals the host buffer, a completed Read leaves the media bytes in
                   the host buffer.
port checker       Concurrent assertions on the ports of ``rnv_top``: outputs idle in
                   reset, valid and payload held until ready on every channel in both
                   directions, burst rules, WLAST count, write ID 0, outstanding limits,
                   no H2M packet interleaving, media command fields, the abort
                   handshake, no new AR or AW after ``bus_master_enable`` falls, and no
                   host access while the last CSTS read gave RDY 0.
=================  ======================================================================

Decisions where the specification leaves room
---------------------------------------------

- A CQ slot may be written only while at most size - 1 entries are
  unreleased, and slots are written in ring order.
- The firmware maps queue operation results to NVMe status: Q_EXISTS, BAD_QID and
  NO_QUEUE to Invalid Queue Identifier (0x4101), BAD_SIZE to Invalid Queue Size
  (0x4102), NO_CQ to Completion Queue Invalid (0x4100) and CQ_IN_USE to Invalid
  Queue Deletion (0x410C). It rejects PC = 0 with Invalid Field, a vector above 32
  with Invalid Interrupt Vector, and an I/O SQ on CQ 0 with Completion Queue Invalid.
  Every other opcode completes with Invalid Command Opcode (0x4001).
- The outputs must be idle from the second cycle of reset, because the reset is
  synchronous.
- A chunk touching a page that answered a read error must carry ``tuser[6]``, and
  no other chunk may, except during a controller reset.
- An H2M packet may arrive during the abort and until CC.EN is set again, because
  every chunk that the block has started still ends as a packet. The FTL model
  takes it and counts its credit.
- The FW_IRQ_STATUS value is sampled between the AR handshake and the first
  RVALID cycle, so ``fw_irq`` is compared over that window. A write to
  FW_IRQ_ENABLE, MBX_POP or EVT_POP has taken effect on ``fw_irq`` two cycles
  after its write response.
- ``fw_irq`` must be high within 64 cycles of the write response of a CC write
  that changes CC.EN, because each such change logs an event. It must be high
  within 20,000 cycles of the last beat of an SQ fetch that carries an admin
  command or an I/O command other than Read, Write and Flush. The second bound
  is a progress bound, since the specification gives the mailbox no latency.
  Both are dropped when the bit is disabled or a controller reset starts.
- A controller reset lasts, for the H2M monitor, from the CC write that clears
  CC.EN until the CC write that sets it again. A byte counts as read when an ID 2
  AR of the same command that covers its 32-byte host beat was accepted before
  the byte was sent.
- The host zeroes a CQ ring before it creates the queue, as a driver does.
- Once the aggregation time has passed, a vector with an unreported entry must
  have sent its message (checked only in ``coalesce_time``; elsewhere a missing
  message is never an error).
- A new CQ starts with phase 1 over whatever its ring holds, and the block never
  reads the ring, so a host that polls by phase must clear a reused ring first.
  ``corner_recreate_stale`` leaves the stale ring in place and consumes only the
  entries it has seen written, which checks the block's part.
- The done of a failed Write may be taken in the cycle of its last H2M beat, but its
  CQ AW must come later.
- An AR or AW that was already valid when ``bus_master_enable`` fell may still be
  accepted, because AXI does not let it be withdrawn.
- An entry written between a vector's firing and its message is counted again, so
  its aggregation time can fire the vector once more with nothing new to report.
  The write monitor therefore allows one message with no new entry, right after a
  message that had some.
- The aggregation time is met when the message AW starts between (TIME - 1) and
  TIME tick periods after the AW of the first uncounted entry, plus 16 cycles for
  the message engine.
- I/O fetch is stopped by CC.SHN if no ID 0 read of an I/O SQ starts later than 8
  cycles after the CC write response.
- After the reset input, an M2H beat of a tag with no command and a done of another
  such tag must each be taken within 300 cycles. Each must log FTL_PROTOCOL with its
  tag, unless the event log reports a lost event, because the two arrive from one
  source within a few cycles.
- An H2M hold of the FTL model stops its credits, except while an early Write done
  is offered. The specification does not say that the FTL must grant credits while
  a Write's done is held, but without them the Write cannot finish and the done
  channel stays blocked, so the model grants them.
- A credit counts for the block from the cycle after ``h2m_credit`` is high, so the
  FTL model counts it in that cycle and stops granting at 32 outstanding.
- A Write's done counts as held from the first cycle in which it is valid while
  ``s_media_done_ready`` is low and the Write has chunks left to send. After that,
  packets of at most three other Writes that had sent nothing may come before the
  held Write's first packet. A Write whose data read the H2M monitor saw before the
  done was held counts as in progress, not as one of the three, because several
  chunks can be started at once.
- The end of a controller reset cannot be seen at the stream ports, so
  ``credit_reset`` grants a credit in the cycle after the FTL model sees
  ``media_abort_req`` low.
- No list slot count is specified, so only 4 KiB and 16 KiB Reads (no list, or a
  list of three entries) must reach 128 at the FTL at once. For 64 KiB and 128 KiB
  Reads ``dispatch_tags`` prints the count and checks completion only.
- A media command offered no later than the cycle in which ``media_abort_req``
  rises may still be taken during the abort, because its valid cannot be
  withdrawn. The FTL model drops it with every tag, or at once when it has already
  dropped them. One offered later is an error.

Tests
-----

==============  ==========================================================================
test            stimulus and checks
==============  ==========================================================================
four_slot       An I/O CQ of 4 entries on an SQ of 8. The host fills it, holds the release
                while commands wait, and consumes 12 entries. The entries must land at
                slots 0 to 3 three times with P = 1, 0, 1, and the controller must not
                write a fourth unreleased entry.
random_rw       Random Read, Write and Flush up to 8 KiB on one I/O pair with random
                PRP1 offsets and PRP2, Get Features on the admin queue, random
                backpressure and latency everywhere, random admin queue sizes.
                The row with ``+LAT_B_FLOOR=300`` adds 300 cycles to every write
                response, which holds 16 writes unacknowledged.
random_multi    Eight SQs on four shared CQs, lengths up to 128 KiB with PRP lists, one
                CQ released only a whole ring at a time.
admin_path      Identify, Get and Set Features with DW0, unknown opcodes, create and
                delete with every queue error, a non-media I/O opcode, recreation at the
                same addresses, and an AER completed by an invalid doorbell.
check_table     Each row of the check table, the Flush broadcast NSID, and a non-media
                I/O opcode, then random traffic.
bad_doorbell    A doorbell while disabled is ignored; each invalid-doorbell reason is
                logged with its queue, value and CQ bit and changes nothing.
cq_full         Three SQs on a full 2-entry CQ with 59 commands waiting while two other
                SQs and the admin queue drain; then one doorbell frees a whole ring.
prp_list        The design-review list layouts (list at 0xFF0 for 12 KiB, 128 KiB with
                a PRP1 offset and the list at 0xF00, lists chained mid-command and at the
                first entry), Read and Write, then 128 KiB traffic.
data_errors     Read errors on Write data, write errors on Read data with a minimal B
                latency, then a CQ write error and an SQ fetch error, each fatal with its
                event, each recovered by a controller reset.
ftl_errors      FTL error status, early Write done with an error, Read packets one beat
                short or long (Data Transfer Error and an FTL_PROTOCOL event).
ctrl_reset      CC.EN cleared twice with 160 commands in flight and slow media, abort
                with packets in progress, then traffic after re-enable.
hw_reset        Reset values, then ``rst`` in mid-traffic with every model reset, a
                register read in the first cycle after reset, then traffic.
sq_delete       SQ delete with media and mailbox commands outstanding; its completion
                follows every completion of the SQ, then the SQ is recreated.
aer_small_cq    A deferred AER on a 2-entry admin CQ while other admin commands complete,
                and its deferred post retried while that CQ is full.
msix            A masked vector sets its PBA bit and sends one message on unmask,
                coalescing by a threshold of 4, and the function mask.
bus_master      No AR or AW is accepted once ``bus_master_enable`` has been low for 100
                cycles.
shutdown        CC.SHN with traffic in flight reaches SHST = 10, then a controller reset.
namespaces      Three namespaces with 4 KiB blocks: NSID and length rejections, a 128 KiB
                Write, then traffic up to 64 KiB.
regs            Reset values, read-only and unmapped registers, partial-strobe writes
                (ignored except in the MSI-X table), ASQ low bits, and a CC check failure
                at enable (CFS and FATAL event 3) cleared by CC.EN 1 to 0.
reset_stress    Six rounds of traffic on freshly created queues ended at random by a
                controller reset, the reset input, or an enable cleared before or around
                the firmware's ENABLE_ACK, with up to 128 commands in flight.
coalesce_time   A threshold of 8 and a time of 3 ticks of 100 cycles: after every burst
                and an idle gap each vector has sent a message, and fewer messages than
                entries were sent.
big_queues      1,024-entry SQs and CQ wrapped more than twice, the CQ released a whole
                ring at a time.
perf            Idle fetch and completion latencies, then throughput with 4 KiB Reads on
                eight SQs and four CQs, zero-latency media and ready host memory.
==============  ==========================================================================

Design-review and queue corner tests
------------------------------------

These tests each work one failing case of the design review, or one queue corner
case of the requirements, through the ports. They use the same models and checks
as the tests above, with the model settings named in each row.

========================  ================================================================
test                      stimulus and checks
========================  ================================================================
review_early_write_done   Writes of 8 to 128 KiB with host read latency up to 400 cycles,
                          which the FTL fails with a done as soon as it takes the command.
                          The done must be offered before the last H2M beat, taken no
                          earlier than that beat, and the CQ AW must follow it. Every
                          beat of the failed Write must still reach the FTL, none after
                          its entry, and the status is the FTL's. The blocks read back
                          unchanged, and 150 later Writes, some on the same tags, carry
                          only their own data.
review_h2m_read_error     A 4 KiB Write whose host data read answers SLVERR on one beat
                          (middle, last, first, and in the second page of a PRP1 offset
                          of 0x800). Exactly one chunk carries ``tuser[6]``, the Write
                          completes with Data Transfer Error, and a Read returns the
                          media bytes saved before the Write. A clean Write of the same
                          blocks is then stored.
review_reset_waits_fw     29 commands held by firmware and the FTL, then CC.EN cleared
                          while firmware answers RESET_ACK 3,000 cycles late. Until then
                          CSTS.RDY reads 1, FW_STATUS shows state 3, BUSY_TAGS keeps every
                          held tag, no host read is accepted after the first 200 cycles
                          and a new doorbell is not fetched. RDY reads 0 only after
                          RESET_ACK, and BUSY_TAGS is then 0.
review_defer_unblocks     Three AERs and an Identify on a 4-entry admin CQ. Firmware defers
                          the AERs and the Identify completes with no CQ head doorbell.
                          Then a 2-entry I/O CQ is filled so that its SQ is credit-blocked,
                          the pair is deleted and recreated, and fetch resumes.
review_sqhd_covers        A 2-entry SQ on a CQ shared with a busy 64-entry SQ, zero-latency
                          FTL. For 200 single Flushes the SQHD must be the slot after the
                          command, so the host can always submit the next one.
review_bme_then_reset     A 4 KiB Write with a PRP1 offset of 0x800. ``bus_master_enable``
                          falls while the first of the chunk's two data reads waits for
                          AR ready, then CC.EN is cleared. CSTS.RDY must fall within
                          10,000 cycles, no AR or AW raised after the fall may be
                          accepted, and the H2M packet must end with all 128 beats. The
                          H2M monitor must see filler bytes in the run.
corner_shared_cq_full     Four SQs with 10 commands each on one 8-entry CQ that the host
                          does not release. Seven entries are written, every SQ still has
                          work, one head doorbell frees the ring, and all 40 entries land
                          in ring order with the right phase.
corner_one_doorbell_ring  Twice, one tail doorbell submits 1,023 Flushes to a 1,024-entry
                          SQ, all 1,023 entries are written with no head doorbell, four
                          more commands wait, and one head doorbell frees the whole ring.
corner_recreate_stale     An 8-entry pair is deleted and recreated at the same addresses
                          twice, leaving the old SQ head at slot 4 and stale entries with
                          P = 1 in the CQ ring. Every new entry must go to the next slot
                          from slot 0 with P = 1 and name a live command.
corner_prp_pool           24 commands with PRP lists at once behind slow Read streams, so
                          that commands wait for the 8 pool slots; none may be lost. Then
                          16 Reads and Writes of 128 KiB back to back with lists at 0,
                          0xF00, 0xFF0 and 0xFC0, and the written blocks read back.
corner_cq_credit          1,000 commands on a 1,024-entry SQ behind a 2-entry CQ that the
                          host does not release, while 200 commands on another SQ and
                          admin commands complete. BUSY_TAGS must then be 0. The host
                          releases CQ1 and all 1,000 complete.
corner_arb_burst          For AB = 0 to 7, four SQs of 40 Flushes each, doorbells written
                          while ``bus_master_enable`` is low. Every SQ fetch read names
                          one of them with 1 to 4 entries. With AB = 0 the reads follow
                          the SQs in round-robin order, and for AB below 7 no SQ is kept
                          for more than 2^AB commands while another has work. The first
                          four reads are exempt, because they may have been claimed
                          before every doorbell had landed.
========================  ================================================================

Dispatch and FTL tag tests
--------------------------

These tests check that media commands, mailbox commands and Write data do not wait
for resources that only other commands need, and that packets and dones naming a
tag not at the FTL are dropped and logged. Each one holds part of the FTL model on
purpose.

========================  ================================================================
test                      stimulus and checks
========================  ================================================================
dispatch_admin_blocked    The FTL holds ``m_media_cmd_ready`` low while 24 media commands
                          of every kind (with and without lists, PRP1 offsets in one
                          round) are fetched. With more than 16 of them fetched and
                          waiting, an Identify, an Abort, a Get Features and two Dataset
                          Management commands on I/O SQs must complete within 20,000
                          cycles, and no media command may be taken. Three rounds.
dispatch_admin_reserve    The FTL holds ``m_media_cmd_ready`` low, and eight I/O SQs of 128
                          entries (4 KiB Reads and Writes, the rest Flushes, 1,016 in all)
                          on four CQs of 512 entries are filled and rung. Once I/O fetch
                          stops, BUSY_TAGS must be 124 to 127, because fetch goes on while
                          more than four tags are free and the admin SQ needs one. Sixteen
                          Identify, Abort and Get Features commands must then complete
                          within 20,000 cycles with no media command taken. After the
                          release every command must complete.
dispatch_list_slots       The FTL freezes. Eight 64 KiB Reads reach it and keep their list
                          slots, a 32 KiB Read follows, and then 16 Reads of 4 KiB and 16
                          KiB (aligned, lists of three entries) on the same SQ, and in a
                          second round 4 KiB with an offset, 8 KiB and 12 KiB on two SQs.
                          Every short Read must reach the FTL within 20,000 cycles.
dispatch_h2m_blocked      The FTL stops granting credits. Ten Writes of 16 to 64 KiB spend
                          the credits still held, and some must be left with data. Then
                          18 Reads of 4 to 64 KiB, with and without lists, follow on the
                          same SQ and on another. Every Read must complete within 60,000
                          cycles while no H2M packet moves, no data read of a Write is
                          issued and no Write with data left completes, and fetch and
                          list reads must be seen in that time. Two rounds.
dispatch_tags             128 Reads of ``+READ_KIB`` (4, 16, 64 or 128) on four SQs against
                          a frozen FTL. The test prints the largest number of commands at
                          the FTL, which must be 128 for 4 and 16 KiB, and then checks every
                          completion and the data of every Read (of every fourth Read for
                          64 and 128 KiB).
dispatch_ftl_faults       A done and a packet naming a free tag, the tag of an AER held by
                          firmware, a tag whose done was taken in the cycle before, and a
                          tag done long ago; a packet naming a live Write; chunk 5 of a
                          live 4 KiB Read; a packet naming another live Write with that
                          Write's done offered in the first beat's cycle. The live Write
                          and Read must complete with Data Transfer Error (0x0004), and the
                          last Write too unless the block took its done no later than the
                          first beat. Each fault must be taken and log exactly one
                          FTL_PROTOCOL event naming its tag, with no overflow. Host memory
                          is compared with a snapshot, and every byte outside CQ rings,
                          MSI-X messages and the PRP ranges of live Reads must be
                          unchanged. The AER stays outstanding, and every real command
                          completes once. ``+FAULT_MASK`` (hexadecimal, one bit per
                          fault) runs some faults alone.
dispatch_random           150 media commands of 4 to 128 KiB, aligned and with PRP1
                          offsets, on six SQs and three CQs, with Identify, Abort, Get
                          Features and I/O Dataset Management mixed in. The FTL holds the
                          command channel, H2M (between packets) and dones for up to 2,500
                          cycles at random, releases dones back to back, and fails a few
                          commands, some with an early Write done.
========================  ================================================================

Media interface tests
---------------------

These tests cover the chunk rule on 4 KiB units and the H2M credits. Any test
takes ``+CREDIT_MAX`` (credits outstanding at most, 32 by default) and
``+CREDIT_PCT`` (percent of cycles a credit is granted while below that, 50 by
default). The rows ``random_rw_credit1`` (one credit, 20%), ``dispatch_random_credits``
(three, 5%) and ``lba512_offsets_credits`` (two, 10%) run with scarce credits.

========================  ================================================================
test                      stimulus and checks
========================  ================================================================
lba512_offsets            For each LBADS in ``+LBADS_ORDER`` (9, 12, 10 in ``_s1``; 9, 11,
                          12 in ``_s2``), Writes at every block offset within a unit, of
                          one block, the rest of the unit, two random lengths and 128 KiB
                          (with 128 KiB less a few blocks at offset 0), half of them with a
                          PRP1 offset, and lists at random offsets. Each range is read back
                          into other buffers at other offsets and must equal the Write's
                          data. The FTL model checks every chunk's index, length and bytes.
                          At least two commands of 33 chunks must complete for each LBADS
                          below 12, and short first and last chunks must be seen in both
                          directions. LBADS is changed through firmware with nothing
                          outstanding.
write_slots               No credit from reset. Twelve 64 KiB Writes with lists are
                          submitted on two SQs, then 16 Reads of 64 and 128 KiB. Every Read
                          must complete within 200,000 cycles while no Write moves data,
                          and list reads must be seen. Credits then resume, every Write
                          completes, and 60 random commands of up to 128 KiB follow.
credit_reset              Credits stopped. Five credits are granted, CC.EN is cleared, two
                          more are granted during the abort and one, with ``tready`` high,
                          in the cycle after the FTL model sees the request fall. After the
                          enable, 8 KiB Writes must send exactly as many packets as the FTL
                          model counts credits (8), and then stop. Six credits are granted
                          and ``rst`` is pulsed with a credit, ``tready``, an M2H beat and a
                          done offered for the first cycle after it. The credit must be
                          counted in that cycle, the beat and done taken within 300
                          cycles, and Writes then send exactly one packet. No FTL_PROTOCOL
                          event may follow, and traffic ends the test.
perf_pcie_wr              The host of ``perf_pcie``, 8 SQs on 4 CQs, up to 128 outstanding,
                          credits every cycle. With ``+WRITE_KIB=4``, 20,000 Writes of 4
                          KiB must take at most 200 cycles per completion. With
                          ``+WRITE_KIB=128``, 600 Writes of 128 KiB print the H2M stream
                          rate in bytes per cycle and GB/s. Both check the packet count.
========================  ================================================================

Interrupt, reset and mode tests
-------------------------------

These tests extend ``msix``, ``coalesce_time``, ``ctrl_reset``, ``hw_reset``,
``shutdown`` and ``perf`` with exact counts, every-command bounds and the values
that a reset must keep or clear.

========================  ================================================================
test                      stimulus and checks
========================  ================================================================
irq_threshold             THR = 3 and a time that never expires. Vector 1 gets single
                          entries and must send exactly one message per four, none after
                          three entries and 3,000 idle cycles; a burst of 24 entries gives
                          1 to 6 messages and leaves none unreported. Vector 0 and vectors 2
                          and 32, whose coalescing-disable bits are set, send one message
                          per single entry.
irq_time                  THR = 255, TIME = 12 ticks of 15 cycles, ready host writes. Every
                          message must start 163 to 196 cycles after the AW of the first
                          uncounted entry, also when two more entries follow it inside the
                          window, and exactly one message comes per round.
irq_mask_unmask           Vector 1 masked through a burst and again in the middle of one: no
                          message once the mask write is answered, its PBA bit reads 1,
                          exactly one message after the unmask and the bit then reads 0. An
                          unmask with nothing pending sends nothing. The function mask and
                          MSI-X disable hold vectors 0 to 2 pending; clearing them sends one
                          message each for vectors 0 and 1, while vector 2, also masked on
                          its own, waits for its unmask.
irq_shared_vector         Six CQs with eight SQs on vector 3 (THR = 3, TIME = 2 ticks of 50
                          cycles), CQ8 on vector 3 and CQ7 on vector 4 with interrupts
                          disabled. Vector 4 never sends, traffic on CQ8 alone sends nothing
                          on vector 3, and no entry is left unreported after the time.
shutdown_writes           CC.SHN with Writes held at the FTL. SHST reads 01 at once, admin
                          commands complete while it is 01, no I/O SQ read starts after the
                          shutdown, entries rung afterwards are never fetched, SHST reads 10
                          only after SHUTDOWN_DONE, and firmware writes SHUTDOWN_DONE only
                          when every fetched command has its entry.
shutdown_fetch_stop       Six I/O SQs rung with one Read each in turn, and CC.SHN (01 and 10
                          in turn) written 0 to 17 cycles after the fourth, fifth or sixth
                          doorbell, then CSTS read at once, over 18 controller resets. No I/O SQ read starts after SHST reads 01 or firmware sees
                          event 4, the admin SQ is still read and its command completes,
                          every command fetched before completes, every other one is never
                          read and has no entry until the controller reset drops it, and no
                          media command or I/O entry follows SHST 10. At least one trial
                          must write CC within 20 cycles of a doorbell whose SQ was not yet
                          read, and the test prints how many did.
disable_fetch_stop        Four I/O SQs with six Reads and Writes of up to 16 KiB each, and
                          CC.EN cleared 0 to 300 cycles after the doorbells, over 12 controller
                          resets. No AR or AW starts and no media command is offered after
                          firmware reads event 5 or FW_STATUS state 3. The specification gives
                          no cycle for "at once", so the test prints the requests that start
                          after the CC write's response instead of failing on them. At least
                          one trial must clear CC.EN within 20 cycles of a new host request.
ctrl_reset_full           128 busy tags (BUSY_TAGS) and packets open on both streams, then
                          CC.EN cleared, the second time during a shutdown. When RDY reads 0
                          every host read and write has its response, one abort handshake
                          ran inside both packets, CSTS is 0, and CC, AQA, ASQ, ACQ and every
                          MSI-X table dword, masks included, read back unchanged. Eight more
                          resets follow while media commands stream with a half-ready FTL,
                          then queues are recreated at the same addresses for traffic.
rst_mid_traffic           The reset input with packets open and every model reset with it.
                          No valid or ready output is high from the second reset cycle on.
                          In the first cycle after reset a BAR0 read, a firmware read, an
                          M2H beat of tag 5, a done of tag 9 and an H2M credit are offered
                          (with ``tready`` high), and the beat and the done must
                          be taken and logged (see the decisions above). BAR0 and firmware registers read their reset
                          values and all 33 vectors read masked; a second reset from idle,
                          then traffic.
fatal_errors              An SQ fetch read error, a CQ entry write error and an MSI-X write
                          error in turn. Each sets CFS with one FATAL value (0, 1, 2), no
                          ID 0 read starts afterwards for I/O or admin doorbells, and CC.EN
                          1 to 0 clears CSTS.
fatal_fetch_two_reads     SQ A has a fetch read of two entries in flight and SQ B a read of
                          one entry behind it, with host read latency above 400 cycles. A's
                          read answers SLVERR on its third beat, then (A and B swapped) on
                          its fourth, and B's read is clean. Each round has a Read and an I/O
                          mailbox command among the three entries. CFS must rise with one
                          FATAL event of value 0, no media command may be offered and no
                          mailbox command taken for any of the three entries, and a later
                          doorbell starts no fetch. After CC.EN 1 to 0 CSTS reads 0, and Reads
                          complete on both pairs once the controller is enabled again.
fetch_latency_idle        50 single commands on an idle block, each on its own doorbell:
                          the first ID 0 AR must start within 20 cycles of the cycle in
                          which the doorbell's AW and W were both taken, for every command.
completion_latency_idle   The same run: every CQ entry AW must start within 12 cycles of the
                          later of the done handshake and the last data B.
perf_pcie                 The throughput run of ``perf`` behind a host that answers reads in
                          250 to 350 cycles and writes in 80 to 120, with AR, AW and W ready
                          and R and B valid in 80% of cycles. It prints cycles per
                          completion against the target of 200, and the use of the write
                          channel, the unacknowledged writes and the SQ fetches it saw at
                          the ports.
========================  ================================================================

Targets measured
----------------

============================  ===========================  ==============================
target                        limit                        measured by
============================  ===========================  ==============================
fetch latency                 20 cycles, doorbell to AR    perf, 20 idle Reads, and
                                                           fetch_latency_idle, each of 50
                                                           commands
completion latency            12 cycles to the CQ AW       perf, from the later of done
                                                           and the last data B, and
                                                           completion_latency_idle, each
                                                           of 50 commands
throughput                    200 cycles per completion    perf, 20,000 Reads of 4 KiB,
                                                           host read and B latency up to
                                                           20 cycles, data compared on
                                                           every 16th Read; perf_pcie, the
                                                           same behind a PCIe-like host;
                                                           perf_pcie_wr, 20,000 Writes of
                                                           4 KiB behind that host
============================  ===========================  ==============================

Cover points
------------

Each test prints the cover points it reached. The port checker adds SVA cover
properties for an abort handshake, read data during ``bus_master_enable`` low, 16
writes and 16 data reads outstanding, and a flagged H2M chunk.

============================  ==================================================
cover point                   reached when
============================  ==================================================
cq_filled                     a CQ holds size - 1 unreleased entries
cq_wrap, cq_third_pass        an entry at slot 0 after the first pass, a third pass
msix_message                  an MSI-X message is written
msix_covers_several           one message follows more than one entry
prp1_offset                   a media command with a PRP1 page offset
prp_list_chained              a list page ends in a pointer
prp_list_last_slot_is_data    the last slot of a list page holds data
length_128k                   a 128 KiB command
reject_status_*               a check-table rejection of that status
h2m_discard_flag              an H2M chunk with ``tuser[6]``
chunk_unit_offset             a media command whose SLBA is not on a unit boundary
chunks_33                     a media command of 33 chunks
h2m_short_first_chunk         an H2M chunk 0 that starts inside its unit
h2m_short_last_chunk          a last H2M chunk shorter than 4 KiB
m2h_short_first_chunk         an M2H chunk 0 that starts inside its unit
m2h_short_last_chunk          a last M2H chunk shorter than 4 KiB
h2m_last_credit_used          an H2M packet uses the last credit outstanding
h2m_packet_during_abort       an H2M packet arrives during the abort
h2m_gap_capped                the FTL model raises ``tready`` at its 16-cycle limit
ftl_early_write_done          an early Write done with an error
ftl_packet_length_fault       a Read packet one beat short or long
m2h_tags_interleaved          M2H packets of several tags pending at once
abort_during_m2h_packet       the abort arrives inside an M2H packet
abort_during_h2m_packet       the abort arrives inside an H2M packet
abort_with_work_pending       tags are dropped with work left
deferred_post_cq_full         a deferred post finds its CQ full
bme_h2m_packet_half_sent      an H2M packet is half sent when bus mastering stops
h2m_filler_chunk              an H2M chunk is finished with filler
prp_pool_commands_waiting     list commands wait while 8 are at the FTL
shutdown_with_fetch_pending   CC.SHN is written while a rung SQ waits for its read
============================  ==================================================

Coverage
--------

The simulator counts no line or branch coverage, so ``make coverage`` builds
every testbench of the unit and top-level test lists again under Verilator with
line and user coverage, runs every row with its seed and plusargs, and merges
the data of the passing runs. ``make check`` runs it after ``mutants`` and
before ``test``. Only files under ``rtl/`` are counted. The testbench files
carry no coverage. The checkers are instrumented so that their cover properties
are counted, and their lines are not reported. Rows marked ``random-init`` start
from Verilator's default initial state, because the random start is an option
of the simulator.

You run it as ``make coverage``, or as ``python3 dv/coverage.py --build
build/coverage`` with ``--only REGEX`` to select rows. It prints a table per
file and per unit, the totals, each exclusion with what it removed, and the
cover points. It fails when Verilator or ``verilator_coverage`` is missing, a
testbench does not build within 40 minutes, a run fails, crashes, ends without
its result line or its coverage data, or runs past an hour, the merge fails, a
total is below 90%, an exclusion has no reason or matches nothing, or a cover
point of the table above or a cover property of a checker was never reached. A
failing row listed in the known-issues list is reported as known, and its data
is not merged.

The top-level testbench is built first on all ``--jobs`` (``make`` passes the
core count), the unit testbenches on two jobs each beside it, and the rows of a
testbench start as soon as it is built. Rows run ``--jobs`` at a time, the
slowest of the last run in the same build folder first. The objects of each
build are deleted once it links, which saves about 1.5 GB.

A line is a statement line of a block or of a branch arm, and it counts as hit
when every block on it ran. A branch is an if or else arm, a side of ``?:``, or
a case item. Continuous assignments carry no line points in Verilator, so their
conditions are counted only as ``?:`` branches. The figures are summed over
every instance of a module in every testbench. A cover point whose name ends in
``*`` is reached when any printed name matches it.

Each line of ``dv/coverage_exclusions.txt`` names a file, a line or range, and
the reason. It removes the lines in the range and the branches that start on
them.

=======================================  ==============================================
output in ``build/coverage``             contents
=======================================  ==============================================
``merged.dat``, ``merged.info``          merged Verilator data, and the same as lcov
``annotated/``                           sources with counts on every point
``uncovered.txt``                        lines and branch lines not reached, per file
``runs/``, ``bench/``                    the log and data of every run, and each build
=======================================  ==============================================

Results
~~~~~~~

The figures below were measured by ``make coverage`` on the current RTL, from all
117 rows of the unit and top-level test lists with the three exclusions (760 s on
8 cores, with other jobs on the machine). No row is left out. Every row passed, and
every cover point and checker cover property was reached.

==========  ==================  ==================
unit        lines               branches
==========  ==================  ==================
axi         84/85, 98.8%        34/35, 97.1%
common      58/58, 100%         32/32, 100%
cpl         32/32, 100%         14/14, 100%
dma         292/292, 100%       160/160, 100%
irq         148/148, 100%       70/70, 100%
prp         494/494, 100%       266/267, 99.6%
qctx        524/527, 99.4%      217/219, 99.1%
regs        509/526, 96.8%      218/224, 97.3%
sq_fetch    102/103, 99.0%      50/51, 98.0%
tracker     318/318, 100%       164/164, 100%
total       2561/2583, 99.1%    1225/1236, 99.1%
==========  ==================  ==================

The points still missed are these:

- an R beat with an ID outside the three in use, which the read channel sinks
- an MSI-X table access answered in the cycle it is requested
- enabling with an invalid CC, admin queue creation failing during enable, and
  a controller reset while a queue creation answer is pending
- reads of four firmware registers (interrupt enable, post DW0, queue operation
  base low and high)
- the default arms of the queue context walk, reached only by an unknown queue
  operation
- the SQ fetch reservation clamp, taken only with more than four reservations
  free

Run time
~~~~~~~~

Most of the top-level testbench's time under Verilator went into its host memory
model, which cleared a local 4 KiB page on every byte it read or wrote. The page
is now filled in place, and the memory accessors and the check-table prediction
are no longer inlined, which cut the generated C++ from 38.7 MB to 13.1 MB.
Neither change alters what a test does or checks.

The times below are wall-clock times on 8 cores with ``--jobs 8``, on a machine
shared with other jobs at a load average of 13 to 27. The earlier figures are
those of the flow before the change.

==========================================  ===============  =====================
step                                        before           now
==========================================  ===============  =====================
``make coverage``, from an empty folder     35 min           415 s
top-level testbench build                   307 s alone      134 s beside the unit
                                                             builds, 62 s alone
``top_perf_s1`` with 1,000 commands         87 s             8.8 s
``top_perf_s1``                             about 30 min     248 s
==========================================  ===============  =====================

The slowest rows of that run took the following times. The CPU time is the one
Verilator reports at the end of each run.

==================================  ===========  ========
row                                 wall-clock   CPU
==================================  ===========  ========
``top_perf_s1``                     248 s        151 s
``top_random_multi_s2``             156 s        45 s
``top_random_multi_s1``             154 s        47 s
``dma_s2``                          74 s         20 s
``dma_s1``                          71 s         21 s
``top_namespaces_s1``               37 s         8 s
``top_corner_prp_pool_s2``          34 s         10 s
==================================  ===========  ========

The whole run used 1,502 s of CPU, 428 s of it in the 90 rows and the rest in
the builds. The slowest build was the unit testbench ``tb_regs``, at 318 s on two
jobs. A 2-core machine should therefore take about 13 minutes, because no chain of
steps (the top-level build on two jobs, then ``top_perf_s1``, about 5 minutes)
is longer than half the CPU time. The 2-core time, the run on an idle 8-core
machine and ``make check`` as a whole with coverage in it were not measured.
