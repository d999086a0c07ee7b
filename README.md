# Rottnest-NVMe

Rottnest-NVMe is the NVMe I/O queue engine of a DRAM-less PCIe Gen4 x4 SSD
controller. It sits between the PCIe endpoint's AXI bridge and the flash
translation layer (FTL), serves an admin queue pair and 32 I/O submission and
completion queues of up to 1,024 entries, keeps 128 commands in flight, moves
data by PRP on a 256-bit AXI4 master and drives 33 MSI-X vectors with interrupt
coalescing. It is written in Verilog-2005 for one 333 MHz clock on ASAP7.

```
        host MMIO (BAR0)        firmware
              |                     |
      +-------v---------------------v-------+
      |  registers, doorbells, sequencing   |----> fw_irq
      +---+----------------+------------+---+
          | queue ops      | mailbox,   | MSI-X table
          v                | posts      v
   +--------------+        |       +-----------+
   | queue context|        |       | interrupts|---+
   | store (SRAM) |        |       +-----------+   |
   +--------------+        |             ^         |
     ^ claim   ^ post      v             |         |
     |         |    +-------------+   +------+     |
  +--------+   |    | tracker:    |-->| CQ   |--+  |
  | SQ     |---+--->| 128 tags,   |   | engine|  |  |
  | fetch  |        | cmd store   |   +------+  |  |
  +--------+        +-------------+             |  |
      |                 |      ^ fenced done    v  v
      |             +--------+ +-----------+  +-------------+
      |             | PRP    | | media->   |->| write       |--> AXI AW/W/B
      |             | walker | | host data |  | arbiter     |
      |             +--------+ +-----------+  +-------------+
      |              |   |  media commands      ^ s_axis_m2h, done
      |              |   +--> host->media data --> m_axis_h2m
      v              v              v
   +-------------------------------------------+
   |            read arbiter (IDs 0, 1, 2)     |--> AXI AR/R
   +-------------------------------------------+
```

## Features

- Admin queue pair and 32 I/O SQs and CQs of 2 to 1,024 entries; CQs shared by
  several SQs; queues created and deleted by firmware.
- Round-robin SQ arbitration with an arbitration burst; up to four 64-byte
  entries per read, four reads outstanding.
- CQ credit taken at fetch, so a full CQ stalls only its own SQs and holds no tags.
- 128 commands in flight. Read, Write and Flush go to the FTL in no set order, and
  a command that waits for a list slot, a list read or stream room never holds
  back one that does not need it. Writes hold at most four of the eight list
  slots. Every other command goes to a firmware mailbox,
  which never waits for media dispatch. While media commands wait, I/O fetches
  leave the last four free tags for admin commands, except for a fetch that
  begins in the two cycles before the block sees the wait.
- PRP1, PRP2 and chained PRP lists for 4 KiB pages, up to 128 KiB per command.
  Lists of up to three entries live in the command store, so 128 Reads of 16 KiB
  can all be at the FTL; longer lists take one of 8 pool slots.
- The block tracks the tags at the FTL and drops, with an event, any stream
  packet or done that names another tag.
- 256-bit AXI4 master: Write data reads on one ID with up to 16 outstanding,
  started only on chunk credits from the FTL, so a slow media buffer never holds
  the shared read channel; data, completion and MSI-X writes on one write ID, so
  no completion passes its data.
- Command data moves in chunks on the namespace's 4 KiB units, so with 512-byte
  LBAs every chunk fills part or all of exactly one FTL unit.
- 33 MSI-X vectors with masking, pending bits and coalescing by threshold and time.
- Enable, shutdown and controller reset sequencing, with an abort handshake to
  the FTL and a firmware acknowledge.

## Documents

| document | contents |
|---|---|
| `doc/interface.rst` | ports, registers, errors, resets: the specification |
| `doc/architecture.rst` | units, memories and the interfaces between units |
| `doc/units/` | the microarchitecture of each unit |
| `doc/design_review.rst` | review findings, fixes and what covers them |
| `doc/testplan.rst` | tests and what each checks |
| `doc/known_issues.rst` | failing tests, missed targets and features not yet built |
| `include/rnv_regs.h` | register header for host and firmware software |

## Building and testing

The test command is `make check`, which runs `lint`, `elab`, `formal`, `mutants`,
`coverage` and `test` for Rottnest-NVMe and `ftl-check` (`ftl-lint`, `ftl-elab`
and `ftl-test`) for the FTL. `make mutants` runs the rows of both blocks.
Continuous integration calls it through `.ci/run`.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the behavioural and macro builds |
| `make elab` | the synthesis tool's structural check: no latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test in the simulator; ends with `N passed, M failed` |
| `make mutants` | every row of the mutant table except those in `dv/mutants/left_out.txt`, each named test first run unmutated |
| `make formal` | SymbiYosys proofs of the completion invariants |
| `make model` | the Murphi protocol models (outside CI) |
| `make coverage` | line and branch coverage with Verilator |
| `make synth` | full-size synthesis and timing at 333 MHz |
| `make pnr` | place and route under the stock OpenROAD flow |
| `make ftl-lint`, `make ftl-elab` | the same checks on the FTL's file list |
| `make ftl-test` | the FTL's unit and top-level tests |
| `make ftl-synth` | synthesis and timing of the FTL in its reference configuration |

The tools and their versions are listed in `tools/README.rst`; every command that
names them is in `tools/`.

## Since release 1.1

A shutdown now reports CSTS.SHST 01 only once no I/O SQ fetch read can start,
and logs its firmware event only once every fetched I/O entry has reached the
tracker. Each port delay takes the clock-tree latency that is worst for its own
check. The figures in Measured results are those of this RTL, from `make check`
through `.ci/run`, `make synth`, `make pnr`, both equivalence targets,
`netlist-test`, `netlist-check`, `hold-buffers` and `port-timing`. The protocol
models were not run again, because none of them covers the sequencer.

## Release 1.1

Version 1.1, 2026-12-20. The media interface was reworked for the FTL companion
block: command data moves in chunks on the namespace's 4 KiB units, Write data
reads start only on chunk credits from the FTL and keep up to 16 reads
outstanding, and Writes hold at most four of the eight list slots. The port
constraints now launch from the clock tree's latency, and the tracker's register
file is placed by hand in the layout. The rework was reviewed before its RTL (rows
C1 to C11 of the design review) and its credit rules were checked by a third
Murphi model.

Its figures were measured with `make check` through `.ci/run` on a clean clone
with an empty HOME, `make model`, `make -C model mutants`, `make synth`,
`make pnr`, both equivalence targets, `netlist-test`, `netlist-check` and
`hold-buffers`.

Not run, and why: no DRC beyond the router's and no LVS, because the flow has no
ASAP7 sign-off deck; only `four_slot` runs on the synthesized netlist; CI was not
timed on a two-core machine.

## Release 1.0

Version 1.0, 2026-12-20, the first with every feature of the interface
specification built.

## Measured results

Every figure below was measured on the current RTL by the make target named
beside it; the test and target names are those of `dv/tests/test_list.txt` and the
Makefile.

| figure | target | measured | make target |
|---|---|---|---|
| throughput, 8 SQs on 4 CQs, 4 KiB Reads, 20,000 commands | at most 200 cycles per completion | 137.0 cycles (host memory always ready, read and B latency up to 20 cycles, zero-latency FTL) | `make test` (`top_perf_s1`) |
| the same with a PCIe-like host (reads 250 to 350 cycles, B 80 to 120, 80% ready) | at most 200 cycles per completion | 168.5 cycles | `make test` (`top_perf_pcie_s1`) |
| 4 KiB Writes on the PCIe-like host, 8 SQs on 4 CQs, 20,000 commands | at most 200 cycles per completion | 162.5 cycles | `make test` (`top_perf_pcie_wr_s1`) |
| 128 KiB Writes on the PCIe-like host, Write data stream | printed | 25.5 bytes per cycle (8.5 GB/s) | `make test` (`top_perf_pcie_wr_128k_s1`) |
| Write data stream of the data mover, host read latency 1 to 4, 1 to 60, 100 to 200 cycles | at least 80% at 1 to 60 | 99%, 99%, 99% | `make test` (`dma_rate_s1`) |
| largest number of commands at the FTL, 128 Reads submitted | 128 for 16 KiB Reads | 4 KiB: 128, 16 KiB: 128, 64 KiB: 8, 128 KiB: 8 | `make test` (`top_dispatch_tags_*`) |
| fetch latency, idle doorbell to first AR | at most 20 cycles | 16 cycles, worst of 50 | `make test` (`top_fetch_latency_idle_s1`) |
| completion latency, done or last data B to CQ AW | at most 12 cycles | 12 cycles, worst of 50 | `make test` (`top_completion_latency_idle_s1`) |
| flip-flops outside SRAM macros | at most 11,000 | 10,248 (release 1.0: 10,146) | `make synth` |
| worst setup slack after synthesis, 333 MHz slow corner | 0 or more | +142.1 ps | `make synth` |
| layout: setup and hold slack (hold repair margin 50 ps), router DRC | 0 or more, 0 | +768.9 ps (slow corner), +28.5 ps (fast corner), 0 violations | `make pnr` |
| layout: worst input setup and output hold paths | 0 or more | +1045.1 ps (`rst`, slow corner), +28.5 ps (`media_abort_req`, fast corner) | `make -C syn port-timing` |
| netlists equal to the RTL | proved | synthesized and routed both proved (32 s and 28 s) | `make -C syn equiv-synth equiv-route` |
| synthesized netlist, `four_slot` and reset from X | pass | both pass (1,924 checks in `four_slot`, 405 from X) | `make -C syn netlist-test netlist-check` |
| completion invariants at 4 CQ slots, 2 SQs, 4 tags | proved | proved unbounded by k-induction (depth 4, 9 and 10) | `make formal` |
| mutants (47 rows of Rottnest-NVMe, 31 of the FTL) | every one killed, proved equivalent or waived (at most two in each block) | 72 killed, 5 proved equivalent, 1 waived | `make mutants` |
| line and branch coverage of the RTL | at least 90% each | 99.2% lines, 99.1% branches, every cover point reached (757 s on 8 cores) | `make coverage` |
| protocol models | no error within 5 minutes | ring 65 s, completion path 107 s, H2M credits 332,006 states in 8 s (machine shared with other runs); 33 seeded faults found | `make model`, `make -C model mutants` |

The known-issues list is `doc/known_issues.rst`. Layout is run on the whole
design (48,252 cells after synthesis), not unit by unit.

## Rottnest FTL (companion block)

The Rottnest FTL is a hardware flash translation layer that sits behind
Rottnest-NVMe's media interface and in front of a NAND back end. It maps 4 KiB
logical units to flash pages, buffers host data in 32 slots, keeps the map on
flash with a cache of segments in map memory (a DRAM-less controller's Host
Memory Buffer or SRAM), and reclaims space by garbage collection. It is usable
alone: its top is `rnv_ftl_top`, its file list `rtl/ftl/rnv_ftl.f`, its
specification `doc/ftl/interface.rst`, its units `doc/ftl/architecture.rst`, its
review `doc/ftl/design_review.rst`, its tests `doc/ftl/testplan.rst` and its
register header `include/rnv_ftl_regs.h`. It runs on the same 333 MHz clock.

```
   media interface (commands, H2M credits and data, M2H data, dones, abort)
        |                         |
  +-----v------+  units    +------v-----+      +-----------+
  | command    |---------->| host data  |<---->| data      |<---+
  | front end  |           +------------+      | buffer,   |    |
  +--+-----+---+                               | 16 banks  |    |
     |     | PPNs, pages                       +-----------+    |
     |  +--v---------+   pages   +-----------+       ^          |
     |  | write      |---------->| flash     |-------+----> flash commands,
     |  | allocator  |           | scheduler |<------------ program and read data
     |  +------------+           +-----------+
     v        ^ relocations          ^ erases, GC reads
  +--------+  |   +-------------+    |        +-------------+
  | map    |<-+---| garbage     |----+------->| superblock  |
  | engine |      | collector   |<----------->| manager     |
  +---+----+      +-------------+             +-------------+
      |  ^ misses, write-backs
      |  +------------+
      |  | map cache  |        firmware registers, event log --> s_fw, fw_irq
      v  +------------+
   map memory (AXI4, 64-bit)
```

What works now, at `rnv_ftl_top` against the testbench's reference model:
Reads, Writes and Flush in both LBA formats, partial units merged from their old
data, FUA, idle-timer padding, reads of data still in the buffer, unmapped reads,
map segments missed, loaded and written back through a small cache, garbage
collection of data and map superblocks with host-write pacing and the superblock
reserve, bad dies, firmware bring-up, flush-all, raw flash operations, the media
abort, and the media interface's credit and stream rules, on the behavioural
memories and on the macro models. Failure handling (program and erase failures,
uncorrectable units beyond a host read), range operations and the system test
with Rottnest-NVMe are not built yet; `doc/ftl/known_issues.rst` lists them with every
failing test and missed target.

Every figure below was measured on the current RTL with the FTL testbench's
reference configuration (8 dies, 4 units a page, map memory latency 300 cycles,
zero-latency flash unless the row says otherwise) by the make target named.

| figure | target | measured | make target |
|---|---|---|---|
| 4 KiB random Reads, segments resident, 20,000 commands | at most 200 cycles per completion | 130.0 cycles | `make ftl-test` (`ftl_perf_rand_read_s1`) |
| 4 KiB random Writes, no GC, 20,000 commands | at most 200 cycles per completion | 131.0 cycles | `make ftl-test` (`ftl_perf_rand_write_s1`) |
| 4 KiB random Reads over four times the cache's reach | printed, with the miss rate | 626.2 cycles per completion, 28.4% of lookups miss | `make ftl-test` (`ftl_perf_cache_reach_s1`) |
| 128 KiB sequential Writes and Reads, host stream | at least 0.8 beat per cycle | 0.97 (H2M), 0.98 (M2H) | `make ftl-test` (`ftl_perf_seq_s1`) |
| idle Read: map data to flash read, last flash beat to first M2H beat | at most 16 cycles each | 15 and 9 cycles | `make ftl-test` (`ftl_perf_idle_lat_s1`) |
| flip-flops outside SRAM macros, reference configuration | at most 12,000 | 13,094 (missed, see known issues) | `make ftl-synth` |
| worst setup slack after synthesis, 333 MHz slow corner | 0 or more | +91.3 ps | `make ftl-synth` |
| steady-state 4 KiB random Writes until every superblock was erased twice | no data lost, free superblocks never below the reserve (3), write amplification printed | no data lost; fewest free superblocks 2 (missed, see known issues); write amplification 2.53 | `make ftl-test` (`ftl_steady_s1`) |
