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
  back one that does not need it. Every other command goes to a firmware mailbox,
  which never waits for media dispatch, and four tags stay free for admin
  commands while media commands wait.
- PRP1, PRP2 and chained PRP lists for 4 KiB pages, up to 128 KiB per command.
  Lists of up to three entries live in the command store, so 128 Reads of 16 KiB
  can all be at the FTL; longer lists take one of 8 pool slots.
- The block tracks the tags at the FTL and drops, with an event, any stream
  packet or done that names another tag.
- 256-bit AXI4 master: Write data reads on one ID, one chunk at a time so that a
  held media stream never stops the shared read channel; data, completion and
  MSI-X writes on one write ID, so no completion passes its data.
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

The test command is `make check`, which runs `lint`, `elab`, `formal`, `mutants`, `coverage` and `test`.
Continuous integration calls it through `.ci/run`.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the behavioural and macro builds |
| `make elab` | the synthesis tool's structural check: no latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test in the simulator; ends with `N passed, M failed` |
| `make mutants` | the mutant table's rows of every unit whose tests pass |
| `make formal` | SymbiYosys proofs of the completion invariants |
| `make model` | the Murphi protocol models (outside CI) |
| `make coverage` | line and branch coverage with Verilator |
| `make synth` | full-size synthesis and timing at 333 MHz |
| `make pnr` | place and route under the stock OpenROAD flow |

The tools and their versions are listed in `tools/README.rst`; every command that
names them is in `tools/`.

## Release 1.0

Version 1.0, 2026-12-20. Every feature of the interface specification is built,
and the known-issues list holds no data corruption or hang for a host and an FTL
that keep the specification's rules. The figures below were measured on the
release RTL: `make check` through `.ci/run` on a clean clone with an empty HOME
(lint, elab, formal, mutants, coverage and test, about 18 minutes on 8 cores
shared with a layout run),
`make model`, `make synth`, `make pnr`, both equivalence targets, `netlist-test`
and `netlist-check`.

Not run, and why: no DRC beyond the router's and no LVS, because the flow has no
ASAP7 sign-off deck; only `four_slot` runs on the synthesized netlist; CI was not
timed on a two-core machine (the coverage flow's CPU time suggests about
13 minutes for coverage there). One unit row, `dma_rate_s1`, fails as listed in
the known issues: the Write stream rate at host latencies up to 60 cycles is 76%,
below the 80% the data mover reached before its chunk starts waited for stream
room.

## Measured results

Every figure below was measured on the current RTL by the make target named
beside it; the test and target names are those of `dv/tests/test_list.txt` and the
Makefile.

| figure | target | measured | make target |
|---|---|---|---|
| throughput, 8 SQs on 4 CQs, 4 KiB Reads, 20,000 commands | at most 200 cycles per completion | 137.0 cycles (host memory always ready, read and B latency up to 20 cycles, zero-latency FTL) | `make test` (`top_perf_s1`) |
| the same with a PCIe-like host (reads 250 to 350 cycles, B 80 to 120, 80% ready) | at most 200 cycles per completion | 168.5 cycles | `make test` (`top_perf_pcie_s1`) |
| largest number of commands at the FTL, 128 Reads submitted | 128 for 16 KiB Reads | 4 KiB: 128, 16 KiB: 128, 64 KiB: 8, 128 KiB: 8 | `make test` (`top_dispatch_tags_*`) |
| fetch latency, idle doorbell to first AR | at most 20 cycles | 16 cycles, worst of 50 | `make test` (`top_fetch_latency_idle_s1`) |
| completion latency, done or last data B to CQ AW | at most 12 cycles | 12 cycles, worst of 50 | `make test` (`top_completion_latency_idle_s1`) |
| flip-flops outside SRAM macros | at most 11,000 | 10,243 (release 1.0: 10,146) | `make synth` |
| worst setup slack after synthesis, 333 MHz slow corner | 0 or more | +157.6 ps | `make synth` |
| layout: setup and hold slack (hold repair margin 50 ps), router DRC | 0 or more, 0 | +647.6 ps (slow corner), +38.8 ps (fast corner), 0 violations | `make pnr` |
| netlists equal to the RTL | proved | synthesized and routed both proved (35 s each) | `make -C syn equiv-synth equiv-route` |
| synthesized netlist, `four_slot` and reset from X | pass | both pass (1,911 checks in `four_slot`, 405 from X) | `make -C syn netlist-test netlist-check` |
| completion invariants at 4 CQ slots, 2 SQs, 4 tags | proved | proved unbounded by k-induction (depth 4, 9 and 10) | `make formal` |
| mutants (36 rows) | every one killed, proved equivalent or waived (at most two) | 33 killed, 2 proved equivalent, 1 waived | `make mutants` |
| line and branch coverage of the RTL | at least 90% each | 99.1% lines, 99.1% branches, every cover point reached (473 s on 8 cores) | `make coverage` |
| protocol models | no error within 5 minutes | ring 6.0 M states in 77 s, completion path 3.7 M states in 137 s (machine shared with other runs); 20 seeded faults found | `make model`, `make -C model mutants` |

The known-issues list is `doc/known_issues.rst`. Layout is run on the whole
design (48,397 cells after synthesis), not unit by unit.
