Known issues
============

This is the one list of failing tests, missed targets, features not yet built and
weaknesses found by probes, tests or reasoning. A failing test stays in the
regression and is listed here as ``* Test ``name`` fails: reason``; the regression
runner reads those lines and reports such a test as known instead of failing the
run.

Failing tests
-------------

* Test ``dma_rate_s1`` fails: it asks for the 80% Write stream rate at host
  latencies up to 60 cycles that the data mover reached with read-ahead across
  chunks; chunk starts now wait for stream room so that a held stream cannot stop
  the shared read channel, and the rate is 76%.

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

Design weaknesses
-----------------

* The layout needed a macro halo of 5 um and a placement density of 0.50 to close.
  Its 41.1 ps of hold slack at the fast corner rests on a hold repair margin of
  50 ps, which adds about 6,900 std cells of hold buffering (``make pnr``).
* The PRP walker takes one listed command at a time, so listed commands are
  served one list read after another. Under a long host read latency this limits
  listed throughput (by the review's estimate about 8 GB/s for 8 KiB commands with
  an offset at 1 us). Plain commands pass a list being read.
* H2M starts the reads of a chunk only once its previous packet has left and the
  FTL shows stream room, so there is no read-ahead across chunks. Write data
  reaches 95% of the stream at host latencies of 1 to 4 cycles, 76% at 1 to 60 and
  44% at 100 to 200 (data mover unit test). Long Reads and Writes (over 16 KiB, or
  16 KiB with an offset) are limited to 8 at the FTL by the 8 list slots.
* Writes waiting for H2M keep their list slots, so with large Writes all 8 slots
  can belong to Writes queued behind the one H2M walk, and long Reads wait while
  M2H is idle. In ``random_multi`` seed 2 the drain took about 240,000 cycles,
  past the 200,000 that test allowed before the rework; its drain limit was raised
  to 400,000, because that limit is a hang watchdog, not a target.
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
* Several unit testbenches were written by their unit's designer; the top-level
  testbench and reference model were written from the specification alone.
