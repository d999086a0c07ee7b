Known issues
============

This is the FTL's one list of failing tests, missed targets, features not yet
built and weaknesses found by tests, probes or reasoning. A failing test stays in
the regression and is listed here as ``* Test ``name`` fails: reason``; the
regression runner reads those lines and reports such a test as known instead of
failing the run.

Failing tests
-------------

* Test ``ftl_steady_s1`` fails: the fewest free superblocks seen in steady-state
  random Writes is 2 against the plan's figure of the reserve (3). The GC and map
  streams may draw on the reserve superblocks by the specification, and with exact
  pacing the free count dips to one below it while a victim is relocated. The
  figure is kept as the plan states it.
* Test ``ftl_pick_tags_s1`` fails: with 200 4 KiB Reads offered at once, the FTL
  holds at most 19 commands, where the specification's command checks take every
  command while the FTL is enabled and not paused. A Read is taken only when its
  units can queue for a unit slot, and that queue holds four Reads, so
  ``s_media_cmd_ready`` stays low with 9 to 15 commands at the FTL. The throughput
  targets are met with it (``ftl_perf_rand_read_s1`` holds 18), and the
  specification states no such bound.

Missed targets
--------------

* Flip-flops outside SRAM macros: 13,094 against the budget of 12,000
  (``make ftl-synth``). The largest units are the flash scheduler (its 4-beat
  program data queue is about 1,056 of them), the command front end and host data.
  Cuts proposed by the designers and not made: one read-response register shared
  by the program-data and map paths of the buffer (about 256), each unit step's
  tag and chunk in a register file (about 416), and a shorter read path through
  the buffer's response registers (up to 768).

Features not yet built
----------------------

* Program failure: the units of a failed page are not re-placed. The allocator
  logs PROG_FAIL and frees the page's slots as if it had been programmed, so the
  units of a failed page are lost. The re-placement ports (``am``, ``mrp``,
  ``afn``) are wired and tied off.
* Erase failure retirement, uncorrectable units in merges, map loads and GC scans,
  lost metadata and the map memory error path are specified and partly built, but
  not tested at the top level.
* Range operations (unmap, mark-uncorrectable): the command front end refuses
  them, so a write of ROP_CMD leaves ROP_STATUS.BUSY set. The hold of host Writes
  into an active range is not built either.
* Relocate and release are built in the registers and collector but not tested
  at the top level. Flush-all runs before every audit, and raw read, program and
  erase are tested (``ftl_gcop_raw_s1``). The rebuild audit from flash metadata is
  not written.
* Units of one Read in the same page each take their own flash read.
* The map engine keeps no on-chip cache of directory entries.
* The system test with Rottnest-NVMe is not written.
* No formal proofs of the FTL and no line or branch coverage of its RTL.
* No top-level test drives a map memory error or a reset in mid-traffic. The
  media abort is driven at the top level by ``ftl_abort_done_s1``,
  ``ftl_abort_chunk_*``, ``ftl_abort_late_*`` and ``ftl_abort_random_*``, with
  Reads, Writes, Flushes and FUA Writes in flight, but none of them makes sure
  that GC is collecting when the request rises.

Checks not run
--------------

* Layout, equivalence and netlist tests of the FTL were not run; only
  ``make ftl-synth``.
* The specification leaves open how the unit counters treat pad units and failed
  Reads and what happens when the sequence counter wraps, and the tests check
  neither. No test sends a Read or Write whose SLBA + NLB passes 2^64 - 1, which
  the specification makes out of range.

Weaknesses
----------

* The victim pick checks only the lowest-numbered superblock of the lowest
  non-empty bucket against the room; when it does not fit, no victim is taken even
  if another superblock of that bucket would fit.
* The superblock manager serves one operation at a time: a count change takes 4
  to 6 cycles, plus 4 for each bucket move.
* The garbage collector relocates one page at a time, and it holds only two map
  operation entries, so at the reserve host Writes wait for it: in the random rows
  the last Writes of a round waited up to about 437,000 cycles with no credit
  before they completed. The testbench's limit on a wait for outstanding dones
  was therefore raised from 400,000 to 1,000,000 cycles. It is a hang watchdog,
  not a target: the specification sets no latency for a Write at the reserve.
* The specification gives no formula for the smallest safe reserve. With a reserve
  of 2, ``ftl_small_cache_s1`` stopped at a free count of 0 and
  ``ftl_partial_victim_urgent_s1`` went read-only on a drive 60% full, so the tests
  set a reserve of 3 (5 for the small cache). These are firmware settings, not
  targets, and must be checked against a formula once the specification has one.
* Every dirty map write-back is programmed as a page of its own with three pads.
* A Flush or FUA Write that finds the flush queue full waits on the media command
  port, which takes commands in order, so Reads and Writes offered behind it wait
  too until one of the eight in flight is done.
* The collector's flush before an erase programs the host stream as well, so an
  open host page is padded at every erase (``ftl_steady_s1``: 0.25 pad units per
  host unit, write amplification 2.53). The map updates of that flush draw on the
  map stream's share of the reserve like the collector's own.
* Several units rely on a read and a write of one register-file address in the
  same cycle returning the old word (the map cache's dirty bits and the command
  front end's PPN memories). Both the wrapper and the macro models do so, but the
  macro's own behaviour for that collision has not been checked.
* No top-level test has more than 256 superblocks, so banks 1 to 3 of the
  superblock table run only in its unit testbench (``ftl_blk_s1`` and
  ``ftl_blk_macros_s1``).
* ``ftl_flush_gc_s1`` and ``_s2`` catch a Flush whose data GC erased only on some
  seeds (seeds 3 and 4 did not), and the random rows rarely let a Write overtake a
  Flush. The Flush durability audit assumes no reset in mid-traffic.
* The map memory model accepts a raw-operation buffer at any GCOP_ADDR written
  since reset, which is looser than the layout.
* The testbench's command checks compute SLBA + NLB in 64 bits, so for a range past
  2^64 - 1 they would predict success where the specification says LBA Out of Range.
  No test sends such a range.
* The specification does not define FTL_STATUS.GC_ACTIVE. ``ftl_loaded_gc_s1``
  takes it to mean that a victim is being collected, as the unit plan says.
* Several unit testbenches were written by their unit's designer; the top-level
  testbench and reference model were written from the specification alone.
* Setup slack after synthesis moves by up to a few hundred picoseconds from one
  build to the next with unrelated RTL changes, because synthesis leaves wide nets
  with slews over the limit (1,022 in the FTL's netlist) and times them as they
  are. The worst paths now run from ``rst`` through the buffer's bank arbitration
  (``rnv_ftl_buf_banks``), whose clients' valids and its own open flag carry the
  reset, into the readies and take enables of host data and of the flash
  scheduler's read path. They meet the clock with less than 100 ps to spare, and
  they are the first to check after any change there.
* The acknowledge of an abort also waits for a stored chunk's unit event
  (``hin_valid``), because the unit that event creates counts as busy only a cycle
  later. That hazard was found by reading the RTL, and no test shows it.
* The media driver offers no command on any tag while a started chunk of a
  dropped Write is still to come, which is stricter than the specification
  requires. An abort timed from an H2M beat also counts the beats of such a chunk,
  so the driver can raise the next request before that chunk has ended, which the
  specification rules out (seen once in ``ftl_abort_random_s1``, where the FTL held
  its acknowledge until the chunk ended). The abort rows pass with both.
* The media driver starts no chunk while the request is high. Such a chunk reaches
  the FTL only as a packet whose first beat comes during or after the request,
  which the abort rows do produce from chunks started just before it.
* ``ftl_pick_stress_*`` never starts GC, so the unit pick under GC runs only in
  the random and steady-state rows.
* The proof of M77 sees the superblock manager's RAMs through a proof-only model
  that shows the address only on an access and the write data only on a write. That
  the RAM uses nothing else is read from the wrapper and its macro models and is
  not checked by the proof (Equivalent mutants, Single-port RAM model).
* ``ftl_lba4k_s1`` never reads the map buffer, because only a map segment loaded
  from flash and a raw GC operation read it. M58 (the map-buffer response valid
  held high after reset) is killed there only by the bound assertions
  ``a_reset_quiet`` and ``a_mbuf_only``. ``ftl_gcop_raw_s1`` and
  ``ftl_small_cache_s1`` also fail on it through their data compares, run by hand
  with registers starting at 0.
* M68 (the reset value of the allocator's done valid) is killed only by bound
  assertions that fire in every cycle after reset (``a_log_depth`` and
  ``a_pfail_served``). Every compare of ``ftl_random_s1`` passes with it, run by
  hand without the stop at the hundredth error.
* The three rows of ``ftl_cmd`` (M51 to M53) cannot be drawn again from the
  committed files, because their draw ran on files that differ from the committed
  ones. The other FTL rows repeat exactly.
