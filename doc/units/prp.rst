PRP walker
==========

The PRP walker (``rnv_prp``) turns each media command from the tracker into a
checked media command with a resolved data layout. It reads the command from the
command store, checks it, fetches its PRP list when the data spans more than two
host pages, writes the byte length and list slot to the tag table, and issues the
media command. Later it answers chunk resolution requests from both data movers.

The unit is split into four modules under one top:

=====================  ==========================================================
module                 job
=====================  ==========================================================
``rnv_prp_check``      takes a dispatched tag, reads both command words, runs the
                       checks and passes one token to the issue stage
``rnv_prp_issue``      rejects, or waits for the list, writes the tag table,
                       reads the media fields and issues the media command
``rnv_prp_list``       owns the eight pool slots and fetches a PRP list into one
``rnv_prp_res``        resolves a (tag, chunk) pair into at most two host segments
=====================  ==========================================================

The top holds the arbiter of the command store port and the list pool memory
(``rnv_ram_sp`` of 256 x 64).

Dispatch pipeline
-----------------

Dispatch runs in two stages, so the check of one command overlaps the list walk
and media issue of the one before it. Commands leave in dispatch order, whether
they are rejected or issued.

The check stage reads word 0 and then word 1 of the command. It keeps only what
the checks and the issue stage need (opcode, NSID, PRP1 bits 11:0, NLB and PRP2),
computes the byte length ``(NLB + 1) << cfg_lbads`` in one cycle and the page count
``ceil((PRP1[11:0] + length) / 4096)`` and the verdict in the next. The first
failing check, in the order below, sets the status. Every status except Data
Transfer Error also carries DNR.

=====  ==========================================================  =====================
order  condition                                                   status
=====  ==========================================================  =====================
1      FUSE or PSDT not zero                                       Invalid Field
2      NSID outside 1 to ``cfg_nn`` (a Flush also takes all ones)  Invalid Namespace
3      Read or Write longer than 128 KiB                           Invalid Field
4      Read or Write with PRP1 bits 1:0 set                        PRP Offset Invalid
5      two pages and PRP2 bits 11:0 not zero                       PRP Offset Invalid
6      more than two pages and PRP2 bits 2:0 not zero              PRP Offset Invalid
7      a list entry or list pointer with bits 11:0 not zero        PRP Offset Invalid
8      an error response on a list read                            Data Transfer Error
=====  ==========================================================  =====================

A Flush has length 0 and no PRP checks. Checks 7 and 8 belong to the list walk
and are ordered by entry. The first failing entry in list order decides, and an
error response fails every entry of its beat.

The issue stage takes the token when it is free. A rejected token goes straight
to ``rej_*``. Otherwise the stage starts the list walk (when there are more than
two pages) and, in parallel, reads word 1 again for SLBA and CDW12 to CDW15, so the
check stage need not carry them. Once the list is in, the stage writes length and
slot through ``ttw``, then raises the media command. A Write is pushed to the H2M
queue after the media command was accepted. A list that fails ends in a rejection
with the list status, and its slot is freed at once.

Each command takes three reads of the command store port, two in the check stage
and one in the issue stage, so that port sets the interval between back-to-back
4 KiB Reads.

List walk
---------

A command with more than two pages needs ``pages - 1`` data entries. The walker
takes the lowest free slot, waiting while none is free (commands behind it wait
too), and then plans one list page at a time. Starting at entry address ``A``,
the page has ``512 - A[11:3]`` entries left. When more data entries remain than
that, the last entry of the page (offset 0xFF8) is a pointer to the next list page.
Otherwise every entry read is data, including one at 0xFF8. The next page is
planned only after its pointer has arrived.

The entries of a page are read on ID 1 with 32-byte beats, from ``A`` aligned down
to 32 bytes up to the last entry needed, in bursts of at most eight beats that
never leave the page. A 32-entry list takes one or two bursts per page. Beats
return in order and enter a one-beat staging register, which writes one entry a
cycle to the pool at address ``{slot, entry index}``. ``list_r_ready`` is low only
while the staging register still holds entries. Resolution reads have priority
on the pool port, which can hold the staging register for up to two cycles.

After a failure the walker issues no further reads, accepts and drops the beats
still owed, and then reports the failure.

Chunk resolution
----------------

Each port (H2M and M2H) has one request register, so ``*_res_req_ready`` is a
register. A round-robin arbiter picks the next request, and one resolution runs
at a time. It reads the tag table and word 0 at once, then plans the answer as
soon as the length and PRP1 are known. The rule for chunk ``c`` of a command with
length ``L`` and offset ``off = PRP1[11:0]`` is:

* the chunk covers command bytes ``c * 4096`` up to ``min(L, c * 4096 + 4096) - 1``,
* page ``P(0)`` is PRP1 with bits 11:0 cleared, ``P(1)`` is PRP2 for a two-page
  command, and otherwise ``P(k)`` is list entry ``k - 1``,
* segment 0 starts at ``P(c) + off`` with ``len0 = min(chunk length, 4096 - off)``,
* segment 1 starts at ``P(c + 1)`` with the rest of the chunk.

``*_res_rsp_err`` is set when ``c * 4096 >= L``, which includes every tag of length
0. An error response has both lengths and both addresses zero, and ``addr1`` is
zero whenever ``len1`` is zero. Word 1 is read only for a two-page command whose
chunk reaches page 1. Pool entries ``c - 1`` and ``c`` are read only for a listed
command, and only when needed. The response is one pulse on the requesting port.

==================================================  =======================
event (tracker answering two cycles after a         cycle after the request
request, all ports free)                            handshake
==================================================  =======================
tag table and word 0 requests                       1
plan, then word 1 or pool reads                     3
response, one-page chunk or out of range            4
response, listed command needing one entry          6
response, listed command needing two entries, or    7
two-page command reaching page 1
==================================================  =======================

Shared ports and hazards
------------------------

The command store port carries one read at a time, as the interface rules
require. Resolution has priority over the issue stage, which has priority over the
check stage. A request that was presented but not accepted keeps its client, so
the address never changes under a raised valid.

The tag table is written before the media command is raised, and the FTL cannot
ask for data before it holds the command, so a resolution never reads a stale
length. Pool entries of a slot are written before its command is issued and are
not rewritten until the tag is freed. A slot is freed by ``tag_free_valid`` for its
owner (an eight-entry owner table is compared in parallel), or at once when its
list fails.

Stop and clear
--------------

While ``ctl_stop`` is high the walker takes no dispatch and no token, and raises no
new rejection, media command or list read. A valid already raised stays until it
is taken, and list reads already issued complete. A Write whose media command is
taken during the stop is still pushed to the H2M queue. ``ctl_clear`` frees every
slot and returns every stage to idle. A command store or tag table read that was
accepted before the clear is still answered by the tracker, so the walker drops
that one answer and sends no new read on that port until it has arrived.

Verification
------------

The bound checker asserts payload stability on every handshake, a quiet unit in
reset, no new dispatch, rejection, media command or list read while stopped, one
read in flight on each request port, resolution answers only to an outstanding
request with segments inside their pages, list reads inside one page and at most
eight beats with RLAST where the burst ends, the beat count, the staging rule for
``list_r_ready``, slots with one owner each, DNR on every status but Data Transfer
Error, and H2M pushes only after their media command.

The unit testbench (``tb_prp``) models the command store, the tag table, host
memory with random latency and error responses, the media and H2M sinks, both
resolution clients and the tag release. A reference model written from the rules
above predicts the status, length, pages and media fields of every command, and
each resolution is compared with it. The directed cases cover a 12 KiB Read with
its list at 0xFF0, a list that crosses a page mid-command, 128 KiB with an
unaligned PRP1 and its list at 0xF00, every rejection, a full pool, stop during a
list walk, clear with reads in flight and reset in mid-traffic. Random traffic
follows with both 512-byte and 4 KiB blocks.

A tracker that answers three cycles after the handshake adds one cycle to each
read, which the testbench runs with ``+fast_latency=3``.

=============================================  ===============  ===============
result (unit test)                             2-cycle tracker  3-cycle tracker
=============================================  ===============  ===============
interval of back-to-back 4 KiB Reads           12 cycles        15 cycles
worst resolution latency, ports free           7 cycles         9 cycles
=============================================  ===============  ===============

A generic mapping of the unit, with the pool as a macro, has about 1,230
flip-flops. The largest groups are the staging register (256) and the media
command fields (257).
