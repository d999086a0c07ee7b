Known issues
============

This is the one list of failing tests, missed targets, features not yet built and
weaknesses found by probes, tests or reasoning. A failing test stays in the
regression and is listed here as ``* Test ``name`` fails: reason``; the regression
runner reads those lines and reports such a test as known instead of failing the
run.

Failing tests
-------------

None.

Checks not run in CI
--------------------

* ``make model`` runs outside CI, as required. On 8 cores the models take 57 s
  and 81 s of their five-minute limit, and up to 178 s while other jobs load the
  machine.
* ``make synth``, ``make pnr``, ``equiv-synth``, ``equiv-route``, ``netlist-check``
  and ``netlist-test`` run outside CI. Only ``four_slot`` runs on the synthesized
  netlist. No DRC beyond the router's own and no LVS were run, because there is no
  ASAP7 sign-off deck in the flow.

Limits of the proofs and models
-------------------------------

* The formal proofs are split at the post interface into a context-store harness
  and a completion-engine harness joined by a composition argument
  (``formal/README.rst``), not one end-to-end proof. They leave out controller
  reset, queue deletion and recreation, the ordering of a completion behind its
  data, SQHD, status, DW0 and interrupt events. The store harness has no trace from
  reset to its first wrap; its covers are written but not run.
* The completion-path Murphi model runs with 2 tags, because 3 did not finish in
  five minutes, so three-way request collisions are not checked. It leaves out
  chunk resolution timing, early and late TLAST, H2M, PRP rejections, deferred
  posts and resets, and it tries FTL faults only one at a time, at the start of a
  drain.
* The ring model checks deadlock freedom but not livelock outside its drain mode.
* M32 (the reset value of the tracker's error vector) is waived, not killed or
  proved. The value reaches a port only through a done, firmware post or rejection
  of a tag not taken since the last reset or controller clear, which the interface
  rules forbid, and eqy cannot assume input rules. The tracker checker asserts
  those rules in every test (``a_done_busy``, ``a_fwpost_busy``, ``a_rej_busy``).

Design weaknesses
-----------------

* The layout needs a macro halo of 7 um, a placement density of 0.50 and the
  tracker's register file placed by hand to close. Left to the placer, the register
  file can land where an M5 track crosses its pins, and the router then leaves up
  to 314 spacing faults at them (``make pnr``, ``syn/README.rst``).
* The 28.5 ps of hold slack at the fast corner rests on a hold repair margin of
  50 ps, of which routing took back 21.5 ps on the worst path (an output). Of the
  9,987 hold buffers, 7,044 sit on register-to-register paths and on register
  paths into the macros (``make pnr``, ``make -C syn hold-buffers``).
* The PRP walker takes one listed command at a time, so listed commands are
  served one list read after another. Under a long host read latency this limits
  listed throughput (by the review's estimate about 8 GB/s for 8 KiB commands with
  an offset at 1 us). Plain commands pass a list being read.
* Long Reads and Writes (over 16 KiB, or 16 KiB with an offset) are limited to 8
  at the FTL by the 8 list slots, and long Writes to 4 of them.
* With 16 data reads outstanding, an SQ fetch or a PRP list read can wait behind
  up to 2,048 beats of Write data when the host returns reads of different IDs in
  request order: about 2,048 cycles with an FTL that takes a beat every cycle, and
  about 35,000 with the slowest FTL the stream rule allows (a beat every 17
  cycles). The list credit is held meanwhile, so listed Reads wait on Write data
  in that case. The requirements ask for 16 reads outstanding, and bounding the
  FTL's total stall per packet would be a duty that a banked media buffer cannot
  promise, so the bound is left as it is.
* The drain watchdog of ``random_multi`` is 400,000 cycles. It was raised from
  200,000 while Writes waiting for H2M could hold every list slot; it is a hang
  watchdog, not a target.
* A done taken before the first beat of a packet of its own tag (in the same cycle,
  or earlier, or between two chunks) completes the command with the FTL's status,
  and the rest of its data is dropped as naming a tag not at the FTL. A done or
  first beat for a tag not at the FTL that is still waiting at its port when that
  tag is sent to the FTL again counts for the new command. Only an FTL that breaks
  its rules can cause either; the event log reports the first (completion-path
  model, limits).
* M2H starts resolving a packet only when its first beat leaves the input skid
  buffer, which costs about 10 to 14 cycles per packet. Back-to-back 4 KiB packets
  reach about 93% of the write bus in the data mover's unit test.
* During a controller reset, H2M flags a chunk only when filler was used or a read
  failed; a chunk it completes with real data leaves unflagged. EXOKAY counts as a
  read error.
* A mask write that reaches the interrupt unit after a message's commit point does
  not stop that message. MSI-X table dwords read back undefined until written, so a
  vector that fires before its entry is programmed sends to an undefined address.
* A very fast event source (for example a storm of FTL protocol errors) loses
  events; each loss sets the event log's overflow bit.
* The next CQ entry's AW waits until the current entry's W is accepted; there is no
  address pipelining across entries in the completion engine.
* The firmware reads each command dword with its own command-store read; there is
  no cache of the last word.

Test weaknesses
---------------

* The latency tests use host memory that is always ready, and every throughput
  test uses a zero-latency FTL.
* The interrupt-order check requires only one entry of the vector since its last
  message, and allows one message with no new entry right after a message that had
  some (an entry counted after a fire can fire the vector again).
* Data-read range checks allow whole 32-byte beats around a PRP range.
* Filler is produced only when bus mastering is disabled before a controller
  reset (``review_bme_then_reset``); in the other reset tests every chunk's reads
  were issued before the reset began.
* The MSI-X monitor fails any message for a vector after the response of the write
  that masks it, and any message more than two cycles after the function mask or
  enable changes, which is stricter than the specification (one message already
  chosen may still follow). No test has yet held the write channel across such a
  change.
* ``shutdown_writes`` expects CSTS.SHST to read 01 at its first read after the
  CC.SHN write, and allows an I/O fetch read up to 8 cycles after that write's
  response. The specification lets SHST read 00 while an I/O fetch read is still
  to start. The test passes because no fetch is pending when it writes CC.
  ``shutdown_fetch_stop`` checks the rule itself.
* ``disable_fetch_stop`` fails only on a fetch, transfer or media command that
  starts after firmware sees the controller reset. It does not yet check the
  specification's tighter point (nothing new after the cycle in which
  ``media_abort_req`` rises).
* No top-level check follows, at the media ports, that every chunk of a dropped
  tag leaves before the tag is offered again and before the next request. Only
  the bound checkers inside the block state it (``a_clear_drained`` with
  ``a_idle``). The FTL model would fail a stray packet that follows a new command
  on its tag, but it passes one that follows the next request, and no test keeps
  a started chunk pending until CC.EN is set again.
* M15 (the reset value of the tracker's table-read response valid) is killed only
  by bound assertions (``a_reset_quiet``, then ``a_ttr_rsp_due``). Every compare of
  ``tracker_s1`` passes with it, run by hand without the stop at the hundredth
  error. Since table reads are answered across a controller clear, that register is
  cleared by ``rst`` alone, so the fault acts only after ``rst``.
* Several unit testbenches were written by their unit's designer; the top-level
  testbench and reference model were written from the specification alone.
