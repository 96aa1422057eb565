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
  per-stream timeout.
- Timing wheel of 2,048 slots of 256 ns with slot lists in SRAM, a
  16-entry exact-time sorter, schedule time that never runs backward and
  offset records kept by release time across backward steps.
- Eight egress queues with strict priority, a 64-entry double-buffered gate
  control list, length-based guard band, gate-window drop, and exact
  one-step correctionField update of every Sync.
- Time base with 16 hidden fraction bits, ppb trim, load, step and slew.
- One drop counter per reason and direction, interrupt status with mask,
  and a C register header.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | The RTL. `abt_top.f` is the synthesis file list, `abt_top_lint.f` adds the simulation models of the RAM macros in `rtl/ram_models/`, and `abt_top_sim.f` adds the bound assertion checkers. |
| `include/` | `abt_regs.h`, the register map for software. |
| `doc/` | `specification.rst` (the design), `interface.rst` (ports, registers and reset), `verification.rst` (test plan) and `design_review.rst`. |
| `dv/` | Unit testbenches (`dv/unit/`), top-level testbenches and the reference model (`dv/top/`), bound checkers (`dv/checkers/`), Murphi models (`dv/model/`), proofs (`dv/formal/`), mutants (`dv/mutants/`) and stimulus (`dv/tests/cases/`). |
| `syn/` | Flow configuration, constraints and timing scripts for ASAP7. |

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
rumur, tshark, scapy and the OpenROAD flow for ASAP7. `.ci/run` installs the
packages that are not part of the machine.

The test command, which CI runs, is:

```
make lint elab test mutants
```

CI runs these four targets. The whole run took 13 minutes on 8
cores in a clean clone (100 tests and 30 mutant rows), longer than the ten
minutes aimed at, mostly because of the two-block hop tests and the
mutants.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | Every unit, loopback and top-level test listed in `dv/unit/*/tests.list`, `dv/integ/tests.list` and `dv/top/tests.list` |
| `make test-long` | The long top-level runs |
| `make formal` | SymbiYosys proofs of bufm and hold at small sizes |
| `make model` | The Murphi models of the sequence window and the hold pipeline |
| `make mutants` | The mutant table against the tests that should catch each row |
| `make synth` | Full-size synthesis onto ASAP7 and slow-corner timing |

## Measured results

All figures come from runs on this repository at its current state. Each
names the make target that measured it. The requirements' targets are given
beside them where they set one.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Scheduled frames starting within 2 cycles of release, idle port, open gate (constant-delay hop, 32 streams, modem delay 20 to 250 us, 1,500 frames) | 1,498 of 1,498 released, 100%, worst 1 cycle | 99.9% of 100,000, none later than one maximum frame plus 2 cycles | `make test` (hop_constant_delay) |
| Same, 100,000 frames | not run (about 4.5 hours of simulation) | 99.9% | `make test-long` (hop_constant_delay_100k) |
| Line rate both ways, 60 to 9,212-byte frames with 2 Gb/s scheduled, 600 frames per end | no scheduled frame lost; drops only in best effort | no scheduled loss | `make test` (hop_line_rate) |
| 65-byte scheduled frames under best-effort overload, 1,500 frames per end | no scheduled frame lost; held frames on an idle port all within 2 cycles | no scheduled loss | `make test` (hop_line_rate_small) |
| Sync correctionField against the model, decoded by tshark | 212 Syncs across the hop and 216 on one block, all exact | exact | `make test` (hop_gptp, gptp) |
| Buffer rate, 65-byte frames in and out at once | 1.000 beat a cycle each way | one beat a cycle | `make test` (bufm_rate) |
| Parse rate, back-to-back minimum frames | one frame every 8.00 cycles (Ethernet), 10.00 (radio) | 8 and 10 | `make test` (parse_eth_rate, parse_radio_rate) |
| Initialization after reset | 2,052 cycles | | `make test` (hop_constant_delay) |
| Full-size synthesis, ASAP7, slow corner, 2.778 ns, before placement | 372,732 cells, 62 macros, worst slack +744.3 ps, TNS 0 | 360 MHz | `make synth` |
| Cell conservation and no cell owned twice, bufm at 16 cells | proved to depth 30 (bounded) | | `make formal` |
| Hold release exactly once, never early, in time order, head leaves within 6 cycles, 8 slots and a 4-entry sorter | proved to depth 28 (bounded) | | `make formal` |
| Sequence window model (modulus 8, window 2) | no error, 2,110,216 states | | `make model` |
| Hold pipeline model (4 slots, 4-entry sorter) | no error, 5,973,270 states | | `make model` |
| Mutants of the table | 23 killed, 6 proved equivalent with eqy, 1 waived (m31), of 30 rows | 30 killed, at most 2 waived | `make mutants` |


## Known issues

These stand as of this version. Each is a line and a reason.

- The 100,000-frame run of the constant-delay hop has not been run to the end. It takes about 4.5 hours of simulation; CI runs 1,500 frames.
- The bufm proof is bounded (depth 30, about 14 cycles of traffic after the free list is built). Its k-induction task stayed undecided after 40 minutes and is not run by `make formal`.
- The hold proofs are bounded at depth 28 and do not reach a full wheel turn, a sweep or the sweep queue. They assume egate and the free port are always ready.
- The hold pipeline model still stops admission during a sweep, as the RTL did before the sweep queue was added, so the queue, the restart slot and the epoch mark are covered only by the unit tests.
- Mutant m31 survives the hold tests and is waived. It needs a directed test with a third backward step while two offset records are live, a state no test reaches yet (the floor record).
- hold makes the late test once, at admission. A frame that waits behind a sweep can be released later than LATE_TOLERANCE and is counted as a late release, not as a late drop. doc/units/hold.rst states the bound.
- Two forward steps of a wheel turn or more close together stall admission to hold until the sweep queue empties, and frames judged between the two steps may leave out of order among themselves.
- After a time step egate finds the current gate-list entry by walking the list, about 79 + 4 x (k + 1) clocks for entry k. This is a sequential walk of a RAM once per step, against the rule of no loop that searches a RAM.
- egate's guard band assumes that the MAC takes beats at 10 Gb/s pace. With a bursty MAC a frame can end a few ns after its gate closes.
- egate requests the next frame only once the current one has under 12 beats left, so 60-byte frames have about 15% margin over line rate at egress, and held frames spaced closer than a 10 Gb/s MAC would deliver them start up to 10 cycles late.
- The guard band does not look ahead to a pending gate-list switch. A frame started just before the switch can overrun a gate that the new list closes.
- The sequence timeout compares times modulo about 3.3 days, so a stream silent for close to a multiple of that is not seen as expired.
- The hold sorter key drops the fraction bits of S, so frames due in the same nanosecond leave in insertion order.
- The Ethernet stream CAM is about 120,000 cells. Layout (`make pnr`) has not been set up or run, at full or reduced size, and the gate-level start-from-X check has not been run.
- The radio-to-Ethernet reservation of 1,570 cells for the scheduled class is checked as a reset value only. A hop test at the minimum radio delay with BRIDGE_DELAY set for the full 272 us range, 65-byte scheduled frames and best effort filling the shared pool has not been written.
- Line and branch coverage is not measured yet. The top-level tests print their cover points as counters.
- The top-level tests have no check of frames starting only inside open gate windows; the gate list is checked by the egate unit tests and integ_gates.

