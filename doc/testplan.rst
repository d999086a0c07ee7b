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

The regression rows are in the top-level test list beside the unit-test list.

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
                   an outstanding command of an SQ on that CQ, DW1 zero, one beat and a
                   16-byte strobe. A data write must fall inside the PRP range of an
                   outstanding Read whose entry is not yet written. An MSI-X write must
                   match a vector's address and data, must follow at least one entry of
                   that vector since its last message, and must not come while the
                   vector or the function is masked. No write may come once the host
                   has read CSTS.RDY as 0.
FTL model          Accepts media commands with random backpressure and checks each
                   against the reference model (opcode, NSID, SLBA, CDW12 to CDW15,
                   length, tag not busy). It streams Read chunks in random order,
                   interleaving tags at packet boundaries with random gaps, and checks
                   every Write chunk byte against the host buffer, the chunk order, the
                   beat count and ``tuser[5]``. It gives dones out of order, can fail
                   commands, give an early Write done, or end a Read packet one beat
                   early or late, and runs the abort handshake.
firmware model     Serves the event log and the mailbox through the firmware slave:
                   ENABLE, SHUTDOWN and CTRL_RESET, queue create and delete by queue
                   operations, Identify (a 4 KiB pattern written into host memory),
                   Get and Set Features, a deferred Asynchronous Event Request posted on
                   an invalid doorbell, and Invalid Command Opcode for everything else.
                   It checks that every mailbox command is outstanding, offered once,
                   not a media command, and carries the 16 dwords the host wrote.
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
- A chunk touching a page that answered a read error must carry ``tuser[5]``, and
  no other chunk may, except during a controller reset.
- An H2M packet may not start later than two cycles after the abort request.
- The host zeroes a CQ ring before it creates the queue, as a driver does.
- Once the aggregation time has passed, a vector with an unreported entry must
  have sent its message (checked only in ``coalesce_time``; elsewhere a missing
  message is never an error).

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
bus_master      No AR or AW is accepted while ``bus_master_enable`` is low.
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

Targets measured
----------------

============================  ===========================  ==============================
target                        limit                        measured by
============================  ===========================  ==============================
fetch latency                 20 cycles, doorbell to AR    perf, 20 idle Reads
completion latency            12 cycles to the CQ AW       perf, from the later of done
                                                           and the last data B
throughput                    200 cycles per completion    perf, 20,000 Reads of 4 KiB,
                                                           host read and B latency up to
                                                           20 cycles, data compared on
                                                           every 16th Read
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
h2m_discard_flag              an H2M chunk with ``tuser[5]``
ftl_early_write_done          an early Write done with an error
ftl_packet_length_fault       a Read packet one beat short or long
m2h_tags_interleaved          M2H packets of several tags pending at once
abort_during_m2h_packet       the abort arrives inside an M2H packet
abort_during_h2m_packet       the abort arrives inside an H2M packet
abort_with_work_pending       tags are dropped with work left
deferred_post_cq_full         a deferred post finds its CQ full
============================  ==================================================
