Registers and doorbells
=======================

``rnv_regs`` holds both register slaves and the controller sequencer. It is built
from four modules:

=====================  ============================================================
module                 contents
=====================  ============================================================
``rnv_axil_slave``     AXI4-Lite front end, used by both slaves
``rnv_bar0_regs``      BAR0 map, doorbell queue, MSI-X window forwarding
``rnv_fw_regs``        firmware map, mailbox, posts, queue operation registers,
                       event log, ``fw_irq``
``rnv_ctrl_seq``       controller states, admin creates, queue operation arbiter
=====================  ============================================================

Register slaves
---------------

Each slave holds one write and one read. AW and W are taken into their own
registers in any order, and the write is offered to the register block once both
are held. The block completes it in the same cycle for a plain register, or later
when it must wait (a full doorbell queue, an MSI-X access, a held argument
register). B is raised in the cycle after completion. Reads work the same way
with R. Every ready output comes from a flop, so no path runs from an input
valid to an output ready, and every ready is low for the first cycle after
``rst`` falls. Address bits 1:0 are not decoded.

A write waits, rather than being dropped, in these cases:

=======================================  =================================================
write                                    waits while
=======================================  =================================================
doorbell, controller ready               the doorbell queue is full
MSI-X table or PBA                       the interrupt unit has not answered
AQA, ASQ, ACQ                            an admin create is being offered or is in the
                                         store, to keep the create payload stable
POST_TAG, POST_STATUS, POST_DW0          ``fwpost_valid`` is high and not yet taken
QOP_BASE_LO, QOP_BASE_HI, QOP_ARG        a firmware queue operation is busy
=======================================  =================================================

Doorbells
---------

A full-strobe write to 0x1000 + 8y or 0x1004 + 8y with y up to 32 is pushed into
a four-entry ``rnv_fifo`` of {CQ bit, queue, value bits 15:0} when the
controller is in the ready state, and answered once pushed. Every other write in
0x1000-0x1FFF, and every doorbell outside the ready state, is answered and
dropped. The queue head stays in the FIFO until the store answers it, so the
fields of an invalid doorbell are still at the head when its event is logged.

=======================================  =====
step                                     cycle
=======================================  =====
last of AW and W accepted                0
write offered, pushed into the queue     1
``qop_valid`` (store idle, queue empty)  2
=======================================  =====

Queue operations
----------------

Three sources share the ``qop`` port through an ``rnv_rr_arb``: the doorbell
queue, the enable sequence and the firmware queue operation. ``qop_valid`` and its
payload are a multiplexer of held source registers, with no output register, to
keep the doorbell budget above. Only one operation is outstanding. After a
handshake the arbiter is not consulted until ``qop_rsp_valid``, and a request that
waits for ``qop_ready`` is locked to its source because a new request could
otherwise change the round-robin pick. Every source holds its request until the
response, which then goes back to the source that issued it.

==================  ==============================================================
result of           action
==================  ==============================================================
doorbell            pop the queue; on any result other than OK log BAD_DOORBELL
                    with reason 0 (NO_QUEUE and any other code), 1 (DB_RANGE),
                    2 (DB_SQ_PASS) or 3 (DB_CQ_PASS)
admin create        step the enable sequence
firmware operation  QOP_RESULT takes the code and busy clears
==================  ==============================================================

A firmware create or delete with QID 0 is refused with BAD_QID at once and never
reaches the store. A defer with QID 0 does go to the store, because an
Asynchronous Event Request lives on the admin SQ. QOP_CMD opcodes 0, 6 and 7 are
ignored, as is any QOP_CMD write while an operation is busy. The opcode maps onto
the store code as opcode + 2.

Controller states
-----------------

The sequencer computes next values for the state, CSTS fields, admin create
request, media abort request and the acknowledge flags, and registers ``ctl_stop``,
``fetch_en_admin`` and ``fetch_en_io`` from those next values, so the enables fall
in the same cycle the state leaves ready. CC.EN is read as a level.

=====  ==========  =================================================================
state  name        leaves when
=====  ==========  =================================================================
0      disabled    CC.EN is 1: go to 1
1      enabling    CC.EN is 0: go to 3. Otherwise it steps through the CC check,
                   CREATE_CQ 0, CREATE_SQ 0, the ENABLE event, and then waits for
                   ENABLE_ACK with ``media_abort_ack`` low before setting RDY and
                   going to 2
2      ready       CC.EN is 0: go to 3
3      reset       every drain condition holds: pulse ``ctl_clear``, clear RDY,
                   CFS and SHST, lower ``media_abort_req``, go to 0
=====  ==========  =================================================================

A failed CC check, or an admin create answered with anything but OK, sets CFS,
logs FATAL with value 3 and leaves the controller in state 1 with no further
step. The host recovers by clearing CC.EN, which runs the controller reset like
any other.

Entering state 3 logs CTRL_RESET and forgets any earlier RESET_ACK. The drain
conditions are: ``media_abort_req`` and ``media_abort_ack`` both high, a
RESET_ACK written in state 3, ``rd_idle``, ``wr_idle``, ``h2m_idle``, ``m2h_idle``,
an empty doorbell queue, no firmware or admin create request and no operation in
the store. An admin create already requested when CC.EN clears is finished, and
its result is ignored. ``media_abort_req`` is raised only while
``media_abort_ack`` is low, so a reset that starts before the FTL has dropped the
acknowledge of the previous one waits for it.

A full-strobe CC write with SHN non-zero in state 2 while SHST is 00 clears
``fetch_en_io`` and starts the shutdown wait. SHST becomes 01 in the cycle after
the SQ fetch shows ``io_ar_pending`` low, so the read of an I/O claim that was
already in the store has been accepted by then. SHUTDOWN is logged in the cycle
after ``io_fetch_open`` is seen low, when every I/O read has returned its last
beat and the tracker has counted its entries. Clearing CC.EN during either wait
ends it without the event. SHUTDOWN_DONE then moves SHST from 01 to 10. SHN
writes in other states, during the wait or while SHST is not 00 change only the
CC field.
``fetch_fatal`` and ``wr_fatal_valid`` set CFS in every state. RDY stays 1
during the reset and falls with ``ctl_clear``.

Event log
---------

Each of six sources has a holding register: the sequencer (ENABLE, SHUTDOWN,
CTRL_RESET, FATAL 3), fetch fatal, write fatal, invalid doorbell, SQ deleted and
FTL protocol error. Each cycle the highest-priority held event, in that order, is
offered to an eight-entry ``rnv_fifo`` whose entry is EVT_HEAD bits 28:0. If the
log is full the event is dropped and the overflow bit is set. A source that fires
again while its holding register is still waiting loses the new event, which
also sets the overflow bit. No event is lost without the overflow bit, which
stays set until the next EVT_POP, and a loss in the cycle of that EVT_POP leaves
it set.

Mailbox, command reads and posts
--------------------------------

``mbx_pop`` is a write to MBX_POP gated by ``mbx_valid``, so it pulses in the
cycle the write completes. A read of CMD_DW k sends ``fw_cmd_req_addr`` =
{CMD_SEL, k >= 8} and answers with dword k mod 8 of the returned word. No word is
cached.

POST_GO outside busy raises ``fwpost_valid`` with the POST registers as payload
and sets POST_RESULT.busy, which clears on ``fwpost_rsp_valid`` together with the
CQ full bit taken from ``fwpost_rsp_busy``. ``ctl_clear`` withdraws a post that
was not taken and clears busy, because the tracker forgets the post.

State
-----

Synthesis at 3.0 ns on the ASAP7 slow corner gives about 1,030 flops, with the
largest groups below. The critical path runs from the doorbell queue through the
``qop`` multiplexer, with about 1.4 ns to spare.

===========================  =====
item                         flops
===========================  =====
event log, 8 x 29            232
BAR0 CC, AQA, ASQ, ACQ       149
two slaves                   about 190
doorbell queue, 4 x 23       92
firmware queue operation     89
configuration                104
post registers               about 60
event holding registers      about 50
===========================  =====

Checker
-------

``rnv_regs_checker`` is bound to ``rnv_regs``. It checks both slaves (responses
held until taken, OKAY, no response without a request), the stability of
``qop``, MSI-X, command read and post requests, one ``qop`` and one MSI-X access
outstanding, ``mbx_pop`` only with ``mbx_valid``, the fetch enables against the
state, ``ctl_clear`` only from state 3 with everything drained, the
``media_abort_req`` rise and fall rules, doorbell pushes only in state 2 and never
past four entries, and that a lost event always sets the overflow bit.

Unit test
---------

``dv/unit/regs/tb_regs.sv`` drives both slaves with random AW/W order and
response delays, answers queue operations from a small queue model, answers the
MSI-X window from a dword memory, and stands in for the tracker and the FTL. It
checks reset values, register access, both enable outcomes and every CC check,
the admin creates, firmware queue operations, doorbell order, latency and
invalid reasons, a full doorbell queue, contention on ``qop``, the mailbox and
command reads, posts, the MSI-X window, event overflow and clashes, shutdown,
fatal errors, the controller reset with each drain condition released last, and
the ``rst`` input in mid-operation followed by an access in the first cycle
after it.
