# Albaldah-TSN

Albaldah-TSN is a two-port time-sensitive translator for a wireless backhaul
hop, written in SystemVerilog. It joins one 10 Gb/s Ethernet port to one
10 Gb/s radio-modem port (AXI4-Stream, 64 bits) and is configured over APB.
Toward the radio it stamps each frame with its ingress time and a
per-stream sequence number in a 16-byte trailer. From the radio it strips
and checks the trailer, discards duplicates, and holds frames of scheduled
streams until their ingress time plus a bridge delay, then releases them
through an IEEE 802.1Qbv gated egress with one-step gPTP correction. The
same block sits at both ends of the hop.

This version is not released as 1.0. The layout has not passed sign-off
for any unit, the gate-level run has not finished, and the known issues
below include a possible hang of hold after eight giant forward steps
while one frame waits in admission.

```
             +-------------------- eth-to-radio path ---------------------+
 s_eth  ---> | parse(eth) --> bufm(e2r) --> stamp (8 queues, trailer) --> | ---> m_radio
             +------------------------------------------------------------+
             +-------------------- radio-to-eth path ---------------------+
 s_radio --> | parse(radio) --> bufm(r2e) --> seq --+--> hold --+--> egate | ---> m_eth
             |                                      +-----------+        |
             +------------------------------------------------------------+
   tbase (local time, schedule time, step events) feeds parse, hold and egate
   csr (APB, stream tables, counters, interrupts) reaches every unit
```

## Features

- One 360 MHz clock, asynchronous reset with synchronized release, start-up
  discard on both ingress ports and closing of frames cut at both egress
  ports.
- 2,048 cells of 64 bytes per direction in fakeram macros, linked cells,
  admission at commit with an in-flight reserve, eight class reservations
  and a shared pool with per-class limits.
- 256-entry stream table as a CAM in flops (Ethernet side) and a 256-entry
  stream attribute table (radio side).
- Trailer with ingress time, sequence number, stream index, version and
  CRC-16/CCITT-FALSE, appended with lane realignment.
- Per-stream 64-number sequence window with duplicate and out-of-window
  drops, gap counting, resync after a run of out-of-window frames and a
  per-stream timeout that holds for a silence of any length.
- Timing wheel of 2,048 slots of 256 ns with slot lists in SRAM, a
  16-entry exact-time sorter, schedule time that never runs backward,
  offset records kept by release time across backward steps, and a sweep
  queue that keeps admission going after a giant forward step.
- Eight egress queues with strict priority and a 64-entry double-buffered
  gate control list in flops. After a time step or a list switch the
  running entry is found by a three-clock parallel lookup. The length-based
  guard band looks ahead to a pending list switch, frames too long for
  every window are dropped, and every Sync gets an exact one-step
  correctionField update.
- Time base with 16 hidden fraction bits, ppb trim, load, step and slew.
- One drop counter per reason and direction, interrupt status with mask,
  and a C register header.
- Size parameters on `abt_top` (`NumCells`, `NumSlots`, `NumStreams`) for
  reduced builds, with the full sizes as defaults.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | The RTL. `abt_top.f` is the synthesis file list, `abt_top_lint.f` adds the simulation models of the RAM macros in `rtl/ram_models/`, and `abt_top_sim.f` adds the bound assertion checkers. |
| `include/` | `abt_regs.h`, the register map for software. |
| `doc/` | `specification.rst` (the design) with the unit sections in `doc/units/`, `interface.rst` (ports, registers and reset), `verification.rst` (test plan and results) and `design_review.rst`. |
| `dv/` | Unit testbenches (`dv/unit/`), loopback tests (`dv/integ/`), top-level testbenches and the reference model (`dv/top/`), the gate-level testbench (`dv/gate/`), bound checkers (`dv/checkers/`), Murphi models (`dv/model/`), proofs (`dv/formal/`), mutants (`dv/mutants/`), stimulus (`dv/tests/cases/`), the test runner, the shard runner and the coverage report. |
| `syn/` | Flow configuration, constraints, and the synthesis, timing and layout scripts for ASAP7. |

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
eqy, rumur, tshark, scapy, Icarus Verilog and the OpenROAD flow for ASAP7.
`.ci/run` installs the packages that are not part of the machine.

The test command, which CI runs, is:

```
make lint elab test coverage formal mutants
```

CI runs these six targets in this order. `make test` runs the tests on
coverage builds, and `make coverage` reads their data instead of running
them again. `JOBS=N` limits the simulations run at once (default: the CPU
count). The last clean run of `.ci/run`, in a fresh clone with an empty
HOME on 8 cores shared with a full-size synthesis, took 44 minutes: about 24 for
test (114 tests), a few seconds for coverage, 4 for formal and 13 for the
30 mutant rows. That is over the half hour aimed at. In that run two
mutant rows (m14, m27) failed as 'line gone', because a three-line edit
above them had moved their lines. Their line numbers were corrected and
both rows were run again and killed.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | Every unit, loopback and top-level test listed in `dv/unit/*/tests.list`, `dv/integ/tests.list` and `dv/top/tests.list`, on coverage builds in `build/cov` |
| `make coverage` | Line and branch coverage of `rtl/` per unit and in total, the test plan's cover points and the checkers' cover properties, from the data of `make test`. It reruns only tests whose data is missing or stale. Exclusions, each with its reason, are in `dv/coverage_exclusions.tsv` |
| `make formal` | SymbiYosys proofs of bufm and hold at small sizes, and hold reach witnesses |
| `make mutants` | The mutant table against the tests that should catch each row |
| `make test-long` | The long top-level runs, and `make test-long-hop` |
| `make test-long-hop` | Use case 1 at full size: 8 shards of fixed seeds, `SHARD_JOBS` at once (4 by default, 1 runs them one after another), counts summed |
| `make formal-long` | bufm to depth 30, bufm with abc pdr, and the hold witnesses of a full turn, a sweep and its queue |
| `make model` | The Murphi models of the sequence window and the hold pipeline |
| `make synth` | Full-size synthesis onto ASAP7 and slow-corner timing |
| `make pnr` | Layout unit by unit at reduced sizes with the stock OpenROAD flow (see `syn/README.md`) |
| `make gates` | Synthesis of `abt_top` at the layout sizes and the gate-level run in Icarus from X |

## Measured results

All figures come from runs on this repository. Each names the make target
that measured it. The requirements' targets are given beside them where
they set one.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Use case 1 at full size: scheduled frames starting within 2 cycles of release, idle port, open gate (32 streams, modem delay 20 to 250 us, 8 shards, 112,000 frames of 60 to 512 bytes) | 111,562 held frames released on an idle port, 100% within 2 cycles, largest delay 1 cycle (limit 2,662), no miss | 99.9% of 100,000, none later than one maximum frame plus 2 cycles | `make test-long-hop` |
| Same, 1,500 frames | 1,498 of 1,498 released, 100%, worst 1 cycle | | `make test` (hop_constant_delay) |
| Line rate both ways, 60 to 9,212-byte frames with 2 Gb/s scheduled, 600 frames per end | no scheduled frame lost; drops only in best effort | no scheduled loss | `make test` (hop_line_rate) |
| 65-byte scheduled frames under best-effort overload, 1,500 frames per end | no scheduled frame lost; held frames on an idle port all within 2 cycles | no scheduled loss | `make test` (hop_line_rate_small) |
| Scheduled reservation at the full 272 us hold range, minimum radio delay, 2 Gb/s of 65-byte frames, shared pool full, best-effort jumbo blocking the port | 2,001 of 2,001 scheduled frames released (20,001 of 20,001 in the long run); class 7 peaks at 1,570 cells by the model, equal to its reservation | no scheduled loss | `make test` (hop_sched_reserve), `make test-long` (hop_sched_reserve_long) |
| Gate windows: every `m_eth` frame inside its class's windows with the guard band, across list switches and +100 us and -100 us steps | gates_switch, gates_jumbo_switch, gates_step and hop_gates pass | | `make test` |
| Sync correctionField against the model, decoded by tshark | 212 Syncs across the hop and 216 on one block, all exact | exact | `make test` (hop_gptp, gptp) |
| Buffer rate, 65-byte frames in and out at once | 1.000 beat a cycle each way | one beat a cycle | `make test` (bufm_rate) |
| Parse rate, back-to-back minimum frames | one frame every 8.00 cycles (Ethernet), 10.00 (radio) | 8 and 10 | `make test` (parse_eth_rate, parse_radio_rate) |
| Line and branch coverage of `rtl/` (114 tests, 16 exclusions with reasons) | 99.7% of lines (3,240 of 3,251), 98.8% of branches (1,374 of 1,391); every unit at least 98.9% of lines and 96.4% of branches | 90% each | `make coverage` |
| Test-plan cover points and checker cover properties (same run) | 66 of 66 and 5 of 5 hit | all | `make coverage` |
| Full-size synthesis, ASAP7, slow corner, 2.778 ns, before placement | 447,797 cells, 56 macros, worst slack +981.0 ps, TNS 0 (372,732 cells and 62 macros before the gate list moved into flops) | 360 MHz | `make synth` |
| abt_egate alone after the gate-list change (one commit before the last fixes) | 128,050 cells (was 58,478), 4 macros (was 10), worst slack +622.8 ps, TNS 0 | 360 MHz | `bash syn/run_synth.sh abt_egate` |
| abt_seq alone with the stale bits | 27,221 cells (was 24,003), 4 macros, worst slack +1,461 ps | 360 MHz | `bash syn/run_synth.sh abt_seq` |
| Cell conservation and no cell owned twice, bufm at 16 cells | proved to depth 24 (bounded); depth 30 in the long task | | `make formal`, `make formal-long` |
| Hold exactly once, never early, release order, sorter order and room, due head leaves within 12 cycles (8 slots of 8 ns, 4-entry sorter, 16 cells) | proved to depth 28 (bounded) | | `make formal` |
| Hold reach witnesses | sweep start at step 10, queue append at 23, first release at 28; full turn at 37, end of a sweep at 38, queued frame admitted at 39 | | `make formal`, `make formal-long` |
| Sequence window model (modulus 8, window 2) | no error, 2,110,216 states | | `make model` |
| Hold pipeline model (4 slots, 2-entry sorter, 2 frames, one forward and one backward step, sweep queue, restart slot and epoch) | no error, 893,386 states, 51 s | | `make model` |
| Layout, unit by unit at the layout sizes (NumCells 512, NumSlots 2048, NumStreams 16), after global routing with estimated parasitics | abt_tbase: 18,566 cells, setup +1,294.2 / +1,778.5 ps and hold +42.9 / +10.9 ps at WC / BC; abt_stamp: 19,510 cells and 1 macro, setup +1,289.4 / +1,485.0 ps, hold +52.3 / +27.7 ps. Detailed routing not finished, other six units not run | every net routed, no DRC violation, no negative slack at WC and BC | `make pnr` |
| abt_top at the layout sizes, synthesized | 223,939 cells, 34 macros (before the gate-list change) | | `make gates` |
| Mutants of the table | 24 killed, 6 proved equivalent with eqy, 0 waived, of 30 rows (m14 and m27 after their line numbers were corrected) | 30 killed, at most 2 waived | `make mutants` |


## Known issues

These stand as of this version. Each is a line and a reason.

- hold counts forward steps of a wheel turn or more in a 3-bit epoch. Eight such steps while one frame waits in admission make the count alias, so that frame can look current again. With a 1-bit epoch that case hung the sweep, which waited for ever on the frame. No test or model run reaches eight such steps.
- Two forward steps of a wheel turn or more close together stall admission to hold until the sweep queue empties, and frames judged between the two steps may leave out of order among themselves.
- hold makes the late test once, at admission. A frame that waits behind a sweep can be released later than LATE_TOLERANCE and is counted as a late release, not as a late drop. doc/units/hold.rst states the bound.
- The hold sorter key drops the fraction bits of S, so frames due in the same nanosecond leave in insertion order.
- The hold proofs are bounded at depth 28, and no frame reaches egate before step 28, so exactly-once at egate and never-early are not exercised by a proof. A full turn, the end of a sweep and the queue's admission are reached only in `make formal-long`, at steps 37 to 39. Every engine tried slowed to minutes a step from step 28. The proofs assume egate is always ready.
- The bufm proof is bounded (depth 24 in `make formal`, 30 in `make formal-long`). abc pdr on the joined property stayed undecided after 18 minutes of CPU time, so `make formal-long` fails on it.
- The hold pipeline model runs with two frames and one forward step. Two live records, the floor, a second forward step and key aliasing are left to the unit tests and proofs.
- A frame requested up to 5 clocks after a Qbv change request or a pending entry write is not judged against the new list, so a frame over 4,936 bytes can run into a gate that the new list closes.
- A queue head whose longest window opens at a list switch misses that first window, because selection sees the new gates about 36 ns after the switch and the drop slack is 32 ns. It leaves in the next cycle's window.
- egate's guard band assumes that the MAC takes beats at 10 Gb/s pace. With a bursty MAC a frame can end a few ns after its gate closes.
- egate requests the next frame only once the current one has under 12 beats left, so 60-byte frames have about 15% margin over line rate at egress, and held frames spaced closer than a 10 Gb/s MAC would deliver them start up to 10 cycles late.
- The gate list in flops more than doubled abt_egate (128,050 cells alone) and brought the full design from 372,732 to 447,797 cells.
- The class-7 reservation of 1,570 cells has no spare at the full hold range: hop_sched_reserve peaks at exactly 1,570 by the model. A sending end that also bunches scheduled frames behind a jumbo could need about 1,612 cells. That case has not been tested.
- The top-level reference model compares sequence timeout times modulo 2^32 slices. The stale bits that remove this limit in the RTL are tested in the seq unit testbench only (seq_age).
- A coverage build can take a different random path from a plain build of the same test, so a test must pass on both. `make test` runs the coverage builds and the mutants run the plain ones.
- The Ethernet stream CAM is about 120,000 cells.
- The last clean CI run took 44 minutes on 8 cores, over the half hour aimed at. The top-level hop tests and the mutant rows take most of it.
- `make pnr` has signed off no unit. abt_tbase and abt_stamp reached global routing with positive setup and hold slack at WC and BC, and their detailed routing did not finish in the time available. parse, csr, seq, hold, bufm and egate were not laid out. Two approaches were tried: abt_top whole at the layout sizes, which synthesized to 223,939 cells and was too large to start, and then unit by unit.
- abt_top at the layout sizes is still 223,939 cells, because bufm's 256-bit row and descriptor FIFOs, egate's gate list and the wide datapath registers do not shrink with the three size parameters. bufm (41,322 cells) and egate (128,050) are each past one layout run here.
- `make gates` has no completed gate-level run. Its testbench passes on the RTL at the same sizes, and the Icarus run on the netlist, at under one cycle per second, did not finish.
- At the layout sizes Verilator reports one unused signal (`abt_bufm_read`, pointer bits above 9). `make lint` checks the full-size build only.
