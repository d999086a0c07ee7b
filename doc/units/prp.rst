PRP walker
==========

The PRP walker (``rnv_prp``) turns each media command from the tracker into a
checked media command with a resolved data layout. It reads the command from the
command store and checks it. When the data spans more than two host pages it
fetches the PRP list. It then writes the tag table and issues the media command.
Later it answers chunk resolution requests from both data movers.

The unit is split into four modules under one top:

=====================  ==========================================================
module                 job
=====================  ==========================================================
``rnv_prp_check``      takes a dispatched tag and its class, reads both command
                       words, runs the checks and hands the command on
``rnv_prp_list``       holds the one command with a list, fetches the list into
                       the command store or a pool slot, and owns the eight slots
``rnv_prp_issue``      takes a plain command or the finished list in turn, writes
                       the tag table, reads the media fields and issues the media
                       command
``rnv_prp_res``        resolves a (tag, chunk) pair into at most two host segments
=====================  ==========================================================

The top holds the arbiter of the command store port, the rejection register and
the list pool memory (``rnv_ram_sp`` of 256 x 64).

Dispatch paths
--------------

The check stage hands every command to one of three places. A rejected command
goes to the rejection register, a command of at most two pages goes to the issue
stage, and a command with a list goes to the list holder. Commands therefore
leave in no set order. A plain command passes a command whose list is being read,
and a finished list waits behind at most one plain command.

================  ==============================================================
path              behaviour
================  ==============================================================
plain             check stage to issue stage, no list
short list        2 or 3 entries, written into the command's own command store
                  words, no pool slot
long list         4 entries or more, written into a pool slot taken when the walk
                  starts
rejection         check stage or list holder to the rejection register, never
                  through the issue stage
================  ==============================================================

Check stage
~~~~~~~~~~~

The check stage takes ``disp_tag`` with ``disp_class`` and reads word 0 and then
word 1 of the command. It keeps only what the checks and the next stages need
(opcode, NSID, PRP1 bits 11:0, NLB, PRP2 and SLBA bits 2:0). In the next cycle it
computes the full size ``(NLB + 1) << cfg_lbads``, from it the byte length and a
flag for more than 128 KiB, and with the same ``cfg_lbads`` the unit offset. A
cycle later it has the page count ``ceil((PRP1[11:0] + length) / 4096)`` and the
verdict. The first failing check in the order below sets the status. Every status
except Data Transfer Error also carries DNR.

=====  ==========================================================  =====================
order  condition                                                   status
=====  ==========================================================  =====================
1      FUSE or PSDT not zero                                       Invalid Field
2      NSID outside 1 to ``cfg_nn`` (a Flush also takes all ones)  Invalid Namespace
3      Read or Write longer than 128 KiB                           Invalid Field
4      Read or Write with PRP1 bits 1:0 set                        PRP Offset Invalid
5      two pages and PRP2 bits 11:0 not zero                       PRP Offset Invalid
6      more than two pages and PRP2 bits 2:0 not zero              PRP Offset Invalid
7      class differs from ``disp_class``                           Invalid Field
8      a list entry or list pointer with bits 11:0 not zero        PRP Offset Invalid
9      an error response on a list read                            Data Transfer Error
=====  ==========================================================  =====================

The class follows the tracker's rule. A Read or Write of at most 128 KiB with 3 or
4 pages is a short list (class 1), one with 5 pages or more a long list (class 2).
Every other command, including a Read or Write over 128 KiB and every Flush, is
plain (class 0). Both sides compare the full size, so the classes differ only when
``cfg_lbads`` changed between fetch and check. A Flush has length 0 and no PRP
checks. Checks 8 and 9 belong to the list walk and are ordered by entry. The first
failing entry in list order decides, and an error response fails every entry of
its beat.

The unit offset is the number of 512-byte sectors of the command's first 4 KiB unit
that lie before SLBA, ``(SLBA mod 2^(12 - LBADS)) << (LBADS - 9)``. It is 0 for a
Flush.

=========  ======================
LBADS      unit offset
=========  ======================
9          ``SLBA[2:0]``
10         ``{SLBA[1:0], 0}``
11         ``{SLBA[0], 00}``
12         0
=========  ======================

The offset travels with the command to the tag table, as the length does, so a
later change of ``cfg_lbads`` never changes how a command that passed the check is
cut into chunks.

A command the tracker sent with class 1 or 2 counts against the tracker's list
credit. ``prp_list_done`` pulses for it in the cycle after it leaves the walker,
that is after its media command or its rejection was taken. This holds also for a
command rejected by checks 1 to 7, whatever class the walker computed.

Rejection register
~~~~~~~~~~~~~~~~~~

The rejection register selects the check stage or the list holder and shows the
rejection that the source keeps until ``rej_ready``. When both wait, the list
holder goes first. A source keeps one rejection and can make no other while the
register shows it. When the register falls free, the source it showed last has
nothing waiting, so neither source waits behind more than one rejection of the
other. A rejection never waits for ``m_media_cmd_ready``.

List holder
~~~~~~~~~~~

The list holder takes a command with a list from the check stage whenever it is
idle. It is always idle then, because the tracker's credit keeps at most one such
command in the walker. It keeps the tag, the length, the Write bit and whether the
list is short, so that the check stage is free for the next command at once.

A long list first takes the lowest free pool slot. If none is free it waits, which
only a tracker that ignored ``prp_slot_free`` can cause. ``prp_slot_free`` is
registered and equals "a slot is free" in every cycle, because it is computed from
the next state of the slot bits.

Writes hold at most four of the eight slots (``RNV_WRITE_SLOTS``), so that a long
Read never waits for a slot that a Write waiting for ``m_axis_h2m`` holds. Each
slot has a Write bit, set when a Write takes the slot. The count of slots held by
Writes is the number of slots that are both busy and marked, so every way a slot is
freed (its owner's ``tag_free_valid``, a failed list, ``ctl_clear``, ``rst``) also
takes it out of the count, and the bit itself needs no reset.
``prp_write_slot_ok`` is registered from the next state in the same way and is high
while a slot is free and Writes hold fewer than four. The tracker loads a long
Write only while it is high. A long Write that arrives anyway waits for the count
to drop, as a long list waits for a free slot.

The walk then plans one list page at a time. Starting at entry address ``A``, the
page has ``512 - A[11:3]`` entries left. When more data entries remain than that,
the last entry of the page (offset 0xFF8) is a pointer to the next list page.
Otherwise every entry read is data, including one at 0xFF8. The next page is
planned only after its pointer has arrived. The entries of a page are read on
ID 1 with 32-byte beats, from ``A`` aligned down to 32 bytes up to the last entry
needed, in bursts of at most eight beats that never leave the page.

A long list's beats enter a one-beat staging register, which writes one entry a
cycle to the pool at address ``{slot, entry index}``. ``list_r_ready`` is low
only while the staging register still holds entries. Resolution reads have
priority on the pool port, which can hold the staging register for up to two
cycles.

A short list's beat is taken whole in the cycle it arrives, so ``list_r_ready``
stays high. Entry k goes to lane k of the staging register, and every lane the
beat contributes, the pointer included, is checked at once. Once every entry is
in, the holder writes them into the command store, one lane write at a time, each
waiting for its response:

=====  ===========================  ====================================
entry  command store word           lane (bits)
=====  ===========================  ====================================
0      ``{tag, 1}``                 0 (63:0), over PRP2
1      ``{tag, 0}``                 1 (127:64), over command dwords 2-3
2      ``{tag, 0}``                 2 (191:128), over command dwords 4-5
=====  ===========================  ====================================

After a failure the walker issues no further list reads, accepts and drops the
beats still owed, and then offers the rejection. A long list's slot is freed once
the last owed beat has arrived. A short list that fails makes no lane
write.

Issue stage
~~~~~~~~~~~

The issue stage takes the plain command or the finished list holder. When both
wait it takes the one it did not take last. It raises the tag table write at once
with the length, the unit offset, the slot, the slot valid bit (set for a long list
only) and the Write flag. In parallel it reads word 1 for SLBA and CDW12 to CDW15, which no lane
write touches. The list holder does not keep NSID, so for a listed command the
stage reads word 0 first for NSID. The media command is raised once the tag table
write is taken and the words are in, and the stage then waits only for
``m_media_cmd_ready``. The media fields are held once, in this stage.

The walker receives only Read, Write and Flush, so the stage keeps the two low
opcode bits. In the cycle the media command is accepted the stage shows:

=====================  ==========================================================
output                 value
=====================  ==========================================================
``media_acc_valid``    ``m_media_cmd_valid && m_media_cmd_ready``, with
                       ``media_acc_tag``
``h2m_cmd_valid``      the same for a Write, with ``h2m_cmd_tag``
``prp_list_done``      in the next cycle, for a command sent with class 1 or 2
=====================  ==========================================================

Chunk resolution
----------------

Each port (H2M and M2H) has one request register, so ``*_res_req_ready`` is a
register. A round-robin arbiter picks the next request, and one resolution runs
at a time. It reads the tag table and word 0 at once.

The tag table gives the byte length ``L`` and the unit offset ``u``, so the
command's first byte sits at byte ``512 u`` of its first 4 KiB unit. Chunk ``k`` is
the part of the data in unit ``k`` and covers command bytes ``b0`` up to ``b1 - 1``:

* ``b0`` is 0 for chunk 0 and ``4096 k - 512 u`` for every later chunk,
* ``b1`` is the smaller of ``L`` and ``4096 (k + 1) - 512 u``,
* ``*_res_rsp_last`` is ``b1 == L``, also in an error response,
* ``*_res_rsp_err`` is ``b0 >= L``, which covers every chunk past the end and every
  chunk of a tag of length 0, and on the M2H port every tag whose Write flag
  (``ttr_rsp_write``) is set.

Command byte ``b`` lies in host page ``(o + b) >> 12`` at offset
``(o + b) mod 4096``, with ``o = PRP1[11:0]``. Segment 0 starts at byte ``b0`` and
runs to the end of the chunk or of its page, whichever comes first. Segment 1 holds
the rest at offset 0 of the next page. An error response has both lengths and both
addresses zero, and ``addr1`` is zero whenever ``len1`` is zero. With ``u = 0``,
which is every command at LBADS 12, chunk ``k`` starts at byte ``4096 k`` exactly as
in release 1.0.

The work is split into two stages, so that each holds one short adder chain:

=====  ===================================================================
stage  work
=====  ===================================================================
size   in the cycle the tag table answers: the end ``L + 512 u``, the error
       and last flags, and the chunk length, from ``L``, ``u`` and ``k``
split  once the size and word 0 are registered: the page and offset of
       ``b0``, and the cut of the chunk at the page boundary
=====  ===================================================================

Every chunk after the first starts on a sector boundary of its unit. Its offset in
the page therefore keeps PRP1 bits 8:0 and takes ``PRP1[11:9] - u`` (3 bits) as
bits 11:9. When that subtraction borrows, the chunk starts in page ``k - 1``,
otherwise in page ``k``. The resolution uses no divide. The segment 0 length
register holds the whole chunk until the split, and the split replaces the chunk
index by the page index ``p`` of segment 0.

Page ``P(0)`` is PRP1 with bits 11:0 cleared. A command with a pool slot has
``P(i)`` in pool entry ``i - 1``. For a command without a slot the pages sit in the
command store:

=====  ======================================================
page   place
=====  ======================================================
P(1)   word 1 lane 0 (PRP2, or short list entry 0)
P(2)   word 0 lane 1 (short list entry 1)
P(3)   word 0 lane 2 (short list entry 2)
=====  ======================================================

Word 0 arrives before the split knows whether the chunk borrows, so it keeps the
two word 0 pages that chunk ``k`` can reach. A command without a slot has at most
four pages, so ``k`` is at most 4.

=======  ===================  ===================
chunk    address register     page 1 register
=======  ===================  ===================
0, 1     P(0)                 P(2)
2, 3     P(2)                 P(3)
4        P(3)                 not used
=======  ===================  ===================

The split moves P(3) into segment 0 for chunk 3 without a borrow, and P(2) into
segment 1 for chunk 2 with a borrow. Word 1 is read only for a command without a
slot when ``p`` is 1, or when ``p`` is 0 and the chunk has a second segment. Pool
entries ``p - 1`` and ``p`` are read only for a command with a slot, and only when
needed. The response is one pulse on the requesting port.

==================================================  =======================
event (tracker answering two cycles after a         cycle after the request
request, all ports free)                            handshake
==================================================  =======================
tag table and word 0 requests                       1
size                                                3
split, then word 1 or pool reads                    4
response, chunk whose pages are all in word 0,      5
or an error
response, pool command needing one entry            7
response, pool command needing two entries, or      8
a chunk reaching ``P(1)`` without a slot
==================================================  =======================

Shared ports and hazards
------------------------

The command store port carries one request at a time, a read or a lane write.
Resolution has priority over the issue stage, which has priority over lane writes,
which have priority over the check stage. So a check read waits for at most one
lane write at a time. A request that was presented but not accepted keeps its
client, so the address and lane data never change under a raised valid.

=================  ================================================
command            command store requests
=================  ================================================
plain              3 reads (two at check, one at issue)
short list         4 reads and 2 or 3 lane writes
long list          4 reads
=================  ================================================

The lane writes of a short list are answered before its holder is finished, so the
issue stage and every later resolution read the new lanes. The tag table is
written before the media command is raised, and the FTL cannot ask for data before
it holds the command, so a resolution never reads a stale length. Pool entries of a
slot are written before its command is issued and are not rewritten until the tag
is freed. A slot is freed by ``tag_free_valid`` for its owner (an eight-entry owner
table is compared in parallel), or when its list fails.

Stop and clear
--------------

While ``ctl_stop`` is high the walker takes no dispatch, hands on no command
between its stages, and raises no new rejection, media command, list read or lane
write. A lane write that is waiting but has not yet been shown at the port stays
back until the stop ends. A valid already raised stays until it is taken, and list
reads already issued complete. ``ctl_clear`` frees every slot and returns every
stage, the list holder and the rejection register to idle. A command store request
(read or lane write) or tag table read that was accepted before the clear is still
answered by the tracker, so the walker drops that one answer and sends no new
request on that port until it has arrived.

Verification
------------

The bound checker asserts payload stability on every handshake, lane data
included, and a quiet unit in reset. It checks that nothing new starts while
stopped, and that each request port has one request in flight. Resolution may
answer only an outstanding request, with segments inside their pages, a chunk of
whole sectors, and a chunk shorter than 4 KiB only as chunk 0 or the last. List
reads must stay inside one page with at most eight beats and RLAST where the burst
ends, and the beat count and the staging rule for ``list_r_ready`` must hold. Slots
have one owner each, Writes hold at most four, and ``prp_slot_free`` and
``prp_write_slot_ok`` must match the slot and Write bits in every cycle. The
checker also asserts:

* one listed command in the walker, a free list holder for it, and one
  ``prp_list_done`` for it promptly after its media command or rejection,
* lane writes only for the short list on the list path, to word 1 lane 0 or word 0
  lanes 1 and 2, with page-aligned data,
* no media command before its tag table write, whose Write flag matches,
* ``h2m_cmd_valid`` and ``media_acc_valid`` exactly with the media accept,
* neither the plain path nor the list holder waits behind more than one command
  of the other at the issue stage, and a list failure waits behind at most one
  check stage rejection,
* DNR on every status but Data Transfer Error.

The unit testbench (``tb_prp``) models the tracker (dispatch with ``disp_class``,
the list credit returned by ``prp_list_done``, long lists held while
``prp_slot_free`` is low and long Writes while ``prp_write_slot_ok`` is low, nothing
dispatched while stopped), the command store with lane writes, the tag table with
its Write flag and unit offset, host memory with random latency and error
responses, the media sink, both resolution clients and the tag release. A reference
model written from the rules above predicts the status, class, length, unit offset,
pages and media fields of every command, the lane writes and the command store
words after them, and every resolution with its last flag and the M2H error for a
Write. It finds a chunk's bytes from the LBAs of its unit, counted with the LBADS
the command was checked with, and places them in host pages byte by byte from
PRP1. Every chunk of a command is asked for, with the one past the end and now and
then one further out (up to 63). Outcomes may come in any order, but each belongs
to a command in the walker.

Directed cases cover long list layouts (including 128 KiB with an unaligned PRP1
and its list at 0xF00), short lists of two and three entries in one beat, across
beats and across a list page (entry at 0xFF8 is a pointer), every rejection, list
errors in short and long lists, every class mismatch, an LBADS change while
commands wait in the tracker, a plain Read passing a list read with 1,500 cycles of
host latency, a finished list and a failed list against a stream of plain commands
and of rejections, a long list waiting for a slot while short lists and plain
commands pass, stop during a list walk, stop and clear around lane writes
(accepted and owed, presented and refused, not yet raised), clear with reads in
flight and reset in mid-traffic. For the chunk rule and the Write share they cover:

* 512-byte blocks at every sector offset 0 to 7 within a unit, each with lengths of
  1 to 256 sectors and PRP1 offsets 0, 4, 508, 512, 3,072 and 4,092, with lists
  that end at or cross a list page,
* 33-chunk Reads and Writes of 128 KiB with the list crossing a list page,
* LBADS changed between 9 and 12 while commands wait at the FTL for their data,
  with commands of the new size beside them,
* four long Writes holding their share while a long Read passes a waiting long
  Write, and six failing long Writes that leave the share free for four more.

Random traffic follows with both 512-byte and 4 KiB blocks, random SLBA, and a
small share of commands sent with a wrong class.

A tracker that answers three cycles after the handshake adds one cycle to each
request, which the testbench runs with ``+fast_latency=3``.

=============================================  ===============  ===============
result (unit test)                             2-cycle tracker  3-cycle tracker
=============================================  ===============  ===============
interval of back-to-back 4 KiB Reads           12 cycles        15 cycles
interval of back-to-back 12 KiB Reads (short   34 cycles        40 cycles
list, 2-cycle host latency)
worst resolution latency, ports free           8 cycles         10 cycles
=============================================  ===============  ===============

Listed commands go through the walker one at a time, so the 12 KiB interval is the
whole path of one command: check, list read, lane writes, issue and the credit's
return through the tracker model.

A generic mapping of the unit, with the pool as a macro, has 1,214 flip-flops. The
largest groups are the staging register (256) and the media command fields with
tag and length (251). Chunks on 4 KiB units and the Write share changed release
1.0's 1,209 as follows.

==============================================  =====  ============================================
change                                          flops  reason
==============================================  =====  ============================================
unit offset in the check stage, list holder     +9     taken at the check with the LBADS that sizes
and issue stage                                        the command, written to the tag table
Write bit per pool slot, ``prp_write_slot_ok``  +9     Writes hold at most four slots
resolution length and Write flag registers      -19    the chunk is sized in the cycle the table
                                                       answers, and the segment 0 length register
                                                       holds the chunk length until the split
resolution unit offset                          +3     needed by the split
chunk index of 6 bits in both request           +3     33 chunks, indexes 0 to 32
registers and the resolution
==============================================  =====  ============================================
