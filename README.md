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

This version is not released as 1.0. Every unit except abt_bufm passes
layout sign-off at the layout sizes (abt_egate as its four parts), with
no pin past the slew or load limit. abt_bufm met hold after clock tree
synthesis and global routing, but its detailed routing has not been run to
the end. Five of the passing layouts are from earlier versions with the
same RTL and settings, and `make pnr` has not been run whole on this
version. The known issues below list these and the other open points.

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
  (1,612 cells for the scheduled class toward Ethernet at reset) and a
  shared pool with per-class limits.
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
- Time steps and loads applied one at a time. A written step or load waits
  in the time base until hold has taken up the one before and egate's
  remainder engine is idle (at most 13,500 cycles), STATUS.STEP_PENDING is
  set meanwhile, a second one written while one waits is refused with
  `pslverr`, and a load shows its value plus every increment from seven
  cycles after its write.
- Committed frames wait in bufm in a list linked through a next-frame RAM,
  so a stall downstream never drops a frame. A frame is dropped as no
  buffer only when its class has no cells left within its quota.
- Eight egress queues with strict priority and a 64-entry double-buffered
  gate control list in a small RAM. After a time step or a list switch the
  running entry is found in three clocks by a two-level lookup (every
  eighth entry end in flops, then one row of eight from a RAM). A list
  change switches at least 8,192 ns after its request, longer than the
  longest frame on the wire. While a change is pending, the length-based
  guard band takes for each class the earlier of its close under the
  running list and its close under the new list, so a frame never runs
  into a closed gate even when a later write moves the switch. Selection
  pauses for five clocks after a list change, a step or the list being
  enabled, so every frame chosen later is judged against the new values.
  A window that opens at a switch can be used at once, frames too long for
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
count). The last run of `.ci/run`, in a fresh clone of `18228e5` with an
empty HOME on 8 cores, took 40 minutes and ended with 266 passed,
0 failed: the install step, lint, elab, 215 tests, the 4 coverage checks,
8 proof tasks, the 33 mutant rows and the 3 reported rows. The commits
after it change only documents.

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
| `make formal-long` | bufm to depth 30, bufm with abc pdr, the hold proofs to depth 37, and the hold witnesses of a full turn, a sweep and its queue |
| `make model` | The Murphi models of the sequence window and the hold pipeline |
| `make synth` | Full-size synthesis onto ASAP7 and slow-corner timing |
| `make pnr` | Layout unit by unit at reduced sizes with the stock OpenROAD flow (see `syn/README.md`) |
| `make gates` | Synthesis of `abt_top` at the layout sizes (kept in `build/gate/synth/` and reused while its sources are unchanged), reset from X on the netlist in Icarus, traffic both ways on the netlist in Verilator, and both testbenches on the RTL first |

## Measured results

All figures come from runs on this repository. Each names the make target
that measured it. The requirements' targets are given beside them where
they set one.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Use case 1 at full size: scheduled frames starting within 2 cycles of release, idle port, open gate (32 streams, modem delay 20 to 250 us, 8 shards, 112,000 frames of 60 to 512 bytes) | 111,562 held frames released on an idle port, 100% within 2 cycles, largest delay 1 cycle (limit 2,662), no miss, largest hold 279,666 ns. Run on `81e3f0c`, before the last change to hold's admission of stale frames, which needs a step this run does not have | 99.9% of 100,000, none later than one maximum frame plus 2 cycles | `make test-long-hop` |
| Same, 1,500 frames | 1,498 of 1,498 released, 100%, worst 1 cycle | | `make test` (hop_constant_delay) |
| Held frames of 60 to 1,518 bytes due at the wire time of the frame ahead, and 1 ns to three quarters of it closer, 768 frames | 69 on an idle port at S, all within 1 cycle of S; the other 699 at most 1 cycle after the wire was free, and none later than its first ready cycle when the gap was at or under the wire time; at most 2 cycles after S at the pace of a 10 Gb/s MAC | 2 cycles on an idle port | `make test` (held_spaced) |
| Line rate both ways, 60 to 9,212-byte frames with 2 Gb/s scheduled, 600 frames per end | no scheduled frame lost; drops only in best effort | no scheduled loss | `make test` (hop_line_rate) |
| 65-byte scheduled frames under best-effort overload, sources at the full 10 Gb/s, MAC sinks paced at exactly 10 Gb/s, 1,500 frames per end | no scheduled frame lost; held frames on an idle port all within 2 cycles, largest release delay 2,035 cycles behind best effort (limit 2,662) | no scheduled loss | `make test` (hop_line_rate_small) |
| Scheduled reservation at the full 272 us hold range, minimum radio delay, 2 Gb/s of 65-byte frames, shared pool full, best-effort jumbo blocking the port | 2,001 of 2,001 scheduled frames released; class 7 peaks at 1,570 cells by the model (reservation 1,612). The long run, 20,001 of 20,001, was measured on `705c4e1` with the former 1,570-cell reservation | no scheduled loss | `make test` (hop_sched_reserve), `make test-long` (hop_sched_reserve_long) |
| Same, with the scheduled frames due during a best-effort jumbo at the sending end bunched behind it (26 or 27 frames a bunch, every third period), 3,000 frames | 3,001 of 3,001 released; class 7 peaks at 1,610 cells by the model. With the former 1,570-cell reservation 38 were refused | no scheduled loss | `make test` (hop_sched_bunch) |
| Line rate both ways with scheduled frames of 60 to 9,212 bytes, 600 frames per end | no scheduled frame lost (41 over 1,514 bytes); drops only in best effort | no scheduled loss | `make test` (hop_line_rate_jumbo) |
| Sequence timeout after silences and time-base loads (SEQ_TIMEOUT 16 slices) | restart after 15 slices dropped as a duplicate, after 16 accepted; restarts after loads that move schedule time by 4,294,967,300 and 21,474,836,484 slices accepted as new bases | timeout for a silence of any length | `make test` (seq_timeout_load) |
| Forward steps with frames held, each written once STEP_PENDING reads 0: 13 steps of 1 to 1,907 wheel turns, close pairs 1 to 20 us apart, mixed steps with live offset records, steps on a release edge | all four tests pass; every frame passed over by a step released once and in S order, at most 3,386 cycles after the step (limit 12,000); longest step wait 6,560 cycles (bound 13,500) | order kept | `make test` (steps_forward_many, steps_close_pair, steps_mixed, steps_edge) |
| Gate windows: every `m_eth` frame inside its class's windows with the guard band, across list switches and +100 us and -100 us steps | gates_switch, gates_jumbo_switch, gates_step and hop_gates pass | | `make test` |
| Pending switch moved after a frame was chosen: a rewrite of the pending list or a CHANGE write swept clock by clock around the selection, writes in every clock from 2 before to 5 after the instant W (also with W on a multiple of 2^32 ns), classes 0 and 7, 60 to 9,212 bytes | every frame off the wire before its gate closes under the list in force, OPER_BANK and CHANGE_PENDING as the model gives; a write up to the switch clock takes the switch back (15 times) | no frame through a closed gate | `make test` (gates_moved_rewrite, gates_moved_change, gates_moved_late, egate_switch_move) |
| Random list changes under radio traffic at 9.94 Gb/s, 60 to 9,212 bytes in all classes, 46 requests and 76 writes that moved 70 switches | 1,405 frames sent, all inside their windows under the list in force; seeds 2 to 4 also pass | no frame through a closed gate | `make test` (gates_moved_random) |
| Gate list switch swept around a frame request (change request and pending entry write, -12 to +12 clocks, 50 points each), windows opening at a switch, the exact guard band edge, windows at the drop limit and of 17 ns entries, Syncs through gates | gates_request_sweep, gates_entry_sweep, gates_switch_window, gates_switch_window_edge, gates_guard_edge, gates_min_window and gates_gptp pass (200 Syncs exact) | | `make test` |
| Gate lists whose cycle time differs from the sum of their intervals, interval-0 entries, six 17 ns entries in a row, all gates closed for 12 us with held frames due, Syncs of every PCP and odd lengths, held Syncs at a window's close, `m_eth` stalls at a window's end | every frame inside its windows by the gate model, no window drop where the run fits the frame, held frames in priority order from at most 160 ns after the opening, 205 Syncs exact by the model and by tshark | | `make test` (egate_cycle_remainder, egate_closed_jumbo, egate_sync_classes, egate_stall_window_end) |
| Random time changes with frames held: 100 us and 1 to 100 us steps, each written once the one before is applied, backward steps with two records live, trim and slew, one block and hop | every held frame released once and in order, at most 1,002 cycles after the step that passed it (limit 12,000), largest hold 297,401 ns (limit 400,256) | order kept, hold within MAX_HOLD plus one slot | `make test` (steps_random, hop_steps_random) |
| Same, 100 bursts | not run on this version; on `9fdce46`, before steps waited in tbase: 217 forward and 38 backward steps, at most 2,106 cycles after a step, largest hold 317,783 ns | | `make test-long` (steps_random_long) |
| Step and load handshake: committing writes in adjacent APB transfers, loads that wait during a sweep, steps written during a Qbv change computation and two -20 us steps 40 cycles apart | every second write refused with `pslverr` and changing nothing (8 of 8), every waiting load shown as its value plus every increment from 7 cycles after its write, longest wait 6,575 cycles (bound 13,500), gate windows kept | | `make test` (steps_refused, steps_load_wait, steps_qbv_busy) |
| Steps of 0.95, 1.95, 0.95 and 0.95 turns and ten turn steps, each written as soon as STEP_PENDING clears; +400 us steps with frames a turn ahead of the loader; a 2 ms load with 60-byte frames at radio line rate; forward steps of under a turn in sweeps | every held frame released once and in S order, no no-buffer drop, at most 3,649 cycles after a step (limit 12,000) | order kept, no loss within quota | `make test` (steps_hold_ahead, steps_ahead_of_loader, steps_load_sweep, steps_sub_turn, hop_steps_sub_turn) |
| Sequence number wrap across the hop: 66,000 frames of one held stream back to back at 10 Gb/s, modem faults within 40 numbers of the wrap | on `3cfc245`: A's number wrapped once; B released every frame that arrived whole, in order, at most 2 cycles after S | | `make test-long` (hop_seq_wrap) |
| Sequence window across the wrap at the receiving end | 5 duplicates, 10 out of window, 985 gaps, 1 resync, equal to the plan and the model | | `make test` (seq_wrap_window) |
| Reset with 45 frames held and 727 and 844 cells in use | every register and stream table entry reads as after reset, no frame from before the reset leaves either port | | `make test` (reset_held) |
| Bad radio input: frames cut at every trailer byte and at the last inner beat, runs of 1- to 34-byte frames, R2E_MAX_LEN rewritten during frames, more frames in one slot than SLOT_LIMIT (0 to 8) also during sweeps and in wheel turns 0 to 9, held frames 500 ns either side of MAX_HOLD and LATE_TOLERANCE, the shared pool full, every bad kind mixed with good frames and Syncs under `m_eth` stalls and closing gates | every bad frame in exactly one drop counter, equal to the model and to each test's own count, good frames unaffected, free cells back to 2,048 after every drain, no hang | every bad frame in exactly one drop counter, good frames unaffected, free list back to 2,048, nothing hangs | `make test` (bad_radio, r2e_cut_sweep, r2e_slot_overflow, r2e_sweep_overflow, r2e_slot_turns, r2e_policy_edges, r2e_pool_full, r2e_bad_mix, r2e_max_len_change) |
| Reservations changed while cells are charged (class 7 raised with 1,888 shared cells in use toward the radio, lowered from 1,500 with 1,488 in use toward Ethernet), each frame charged by a ledger of the quota rules | 120 frames admitted each way, 3 ran out of cells each way and 1 more was refused by quota toward the radio, all counted as no buffer, no other counter moved, free cells equal to the ledger after every frame and back to 2,048 after the drain, admission exact again afterwards | | `make test` (e2r_reserve_change, r2e_reserve_change) |
| Ethernet ingress quotas with `m_radio` stopped, each frame charged by the quota rules of the specification | 37 frames admitted and 16 refused as predicted, every E2R_FREE_CELLS reading equal to the charged cells, every credit back after the drain | | `make test` (e2r_quota_exact) |
| `m_radio` ready patterns (every other cycle, low at first beats, a 20,000-cycle stop, random stalls) with every length modulo 8, drops of every reason at full beat rate, table entries and E2R_MAX_LEN rewritten during traffic, a reset with `m_radio` stalled | every frame and trailer equal to the model (520 frames under the ready patterns), 1.000 beats a cycle while a backlog drains | | `make test` (e2r_ready_patterns, e2r_drop_burst, e2r_table_inflight, e2r_max_len_change, e2r_reset_stalled, e2r_full_rate) |
| Registers as software sees them: every word offset, clears meeting drops in the same cycle (99 trials), resets around APB transfers, back-to-back transfers from the first cycle after reset, time snapshots across carries and steps, trim and slew against the documented formula, the free-cell interrupt at its threshold, staged words while a load waits, STEP_PENDING | a drop added in a clear's own cycle survives, 15 transfers of exactly 3 cycles from the first cycle after reset, every value equal to the register map | | `make test` (apb_regs, csr_clear_race, csr_map_sweep, csr_reset_access, csr_time_read, csr_tbase_rate, csr_free_level, csr_staging_pending, csr_step_status) |
| Sync correctionField against the model, decoded by tshark | 212 Syncs across the hop and 216 on one block, all exact | exact | `make test` (hop_gptp, gptp) |
| Buffer rate, 65-byte frames in and out at once | 1.000 beat a cycle each way | one beat a cycle | `make test` (bufm_rate) |
| Parse rate, back-to-back minimum frames | one frame every 8.00 cycles (Ethernet), 10.00 (radio) | 8 and 10 | `make test` (parse_eth_rate, parse_radio_rate) |
| Line and branch coverage of `rtl/` (215 tests, 16 exclusions with reasons) | 99.8% of lines (3,419 of 3,425), 99.3% of branches (1,475 of 1,486); every unit at least 99.5% of lines and 97.8% of branches | 90% each | `make coverage` |
| Test-plan cover points and checker cover properties (same run) | 76 of 76 and 6 of 6 hit | all | `make coverage` |
| Full-size synthesis, ASAP7, slow corner, 2.778 ns, before placement | 332,804 cells, 56 macros, worst slack +854.6 ps, TNS 0, on `e680815` (the RTL of this version) | 360 MHz | `make synth` |
| abt_egate alone, gate list in RAM with the two-level lookup | 54,607 cells, 6 macros, worst slack +770.7 ps, TNS 0, on `a35bc26` | 360 MHz | `bash syn/run_synth.sh abt_egate` |
| abt_egate's four layout parts alone, full size | `abt_egate_gcl` 30,451 cells, 3 macros, +912.4 ps, on `a35bc26`; `abt_egate_queue` 6,178 cells, 3 macros, +1,022.0 ps; `abt_egate_select` 8,651 cells, +1,112.8 ps; `abt_egate_tx` 13,930 cells, +1,406.9 ps, these three on `814970c`, whose RTL of them is that of this version; TNS 0 in each | 360 MHz | `bash syn/run_synth.sh abt_egate_<part>` |
| abt_bufm alone, full size and layout sizes | 19,495 cells, 19 macros, +1,272.9 ps; 20,188 cells, 9 macros, +1,311.6 ps, TNS 0, on `0112e71`, before the commit queue replaced the commit FIFO (it adds one macro) | 360 MHz | `bash syn/run_synth.sh abt_bufm [LAYOUT_SIZES=1]` |
| abt_hold alone, full size | 29,187 cells, 5 macros, worst slack +1,414.7 ps, TNS 0, on `ee469c0`, before the step handshake | 360 MHz | `bash syn/run_synth.sh abt_hold` |
| abt_seq alone with the stale bits | 27,221 cells, 4 macros, worst slack +1,461 ps, on `705c4e1` | 360 MHz | `bash syn/run_synth.sh abt_seq` |
| Cell conservation and no cell owned twice, bufm at 16 cells | proved to depth 24 (bounded); depth 30 in the long task | | `make formal`, `make formal-long` |
| Hold exactly once, never early, release order, sorter order and room, due head leaves within 12 cycles of due while egate is ready (8 slots, 4-entry sorter, 16 cells, steps committed only while hold is ready, egate's ready free) | proved to depth 33 (bounded), which reaches two releases after a forward step | | `make formal` |
| Hold reach witnesses | backward step at step 17, giant and lag sweep at 19, first release at 29 (27 in cover), second at 32, queue append at 28; three releases with a forward step (event at 17) and a backward step (event at 33) before the third, at step 36; full turn at 38, end of a sweep at 47, queued frame admitted at 48 | | `make formal`, `make formal-long` |
| Sequence window model (modulus 8, window 2) | no error, 2,110,216 states | | `make model` |
| Hold pipeline model (two frames, steps only while hold is ready: a walk or a 0.875-turn step and a backward step; a 1.5-turn lag-sweep step and a giant step; a 0.875-turn and a 1.25-turn step) | no error in each of the three configurations, 835,679 to 871,098 states, 159 to 224 s | each under 5 minutes | `make model` |
| Hold model, the ahead sequence cut to three steps, and three backward steps with two records and the floor live | stopped at the 300 s limit after about 900,000 states each, no error until then | | `bash dv/model/run.sh hold_pipeline_ahead` (and `_records`) |
| Hold unit, 0.95, 1.95, 0.95 and 0.95 turns each applied as soon as ready rises, ten turn steps, a 2 ms step with a frame every 10 cycles | every frame released once and in S order; ready again at most 11,189 cycles after a step event (bound 12,000) | | `make test` (hold_ahead_steps, hold_turn_run, hold_giant_traffic) |
| Committed frames behind a stalled next unit, minimum frames at line rate for 8,000 to 10,000 cycles | 1,106 to 1,153 frames queued, none dropped, all committed once and in order; commit port one frame every 3.01 cycles (worst 4) | no no-buffer drop within quota, a frame every 8 cycles | `make test` (bufm_commit_hold, bufm_rate) |
| Egress with a MAC sink paced at exactly 10 Gb/s, back-to-back 60-byte frames from seq and hold | 24.194 cycles a frame, no idle cycle | line rate | `make test` (egate_line_rate) |
| Layout, unit by unit at the layout sizes (NumCells 512, NumSlots 2048, NumStreams 16; seq at 256 streams), egate in four parts, WC / BC with extracted parasitics, each on the RTL and settings of this version (versions in `syn/README.md`) | Meet the pass rule, every net routed, no router DRC violation, no slew or load violation: abt_tbase (18,016 cells) setup +1,397.3 / +1,848.9 ps, hold +56.8 / +22.2 ps; abt_parse (12,894 cells) +1,504.0 / +1,890.8, +70.9 / +38.5; abt_seq (30,366 cells, 4 macros) +1,033.8 / +1,611.6, +80.0 / +35.6; abt_csr (22,798 cells) +1,100.0 / +1,791.7, +68.3 / +30.0; abt_stamp (18,742 cells, 1 macro) +1,314.3 / +1,525.3, +74.6 / +33.7; abt_hold (39,097 cells, 5 macros) +940.6 / +1,663.7, +53.2 / +17.9; `abt_egate_gcl` (34,162 cells, 3 macros) +117.1 / +1,164.5, +72.5 / +32.1; `abt_egate_queue` (8,575 cells, 3 macros) +595.6 / +1,153.6, +101.8 / +46.8; `abt_egate_select` (12,114 cells) +1,030.0 / +1,363.4, +47.1 / +24.7; `abt_egate_tx` (15,555 cells) +923.5 / +1,477.8, +87.8 / +42.8. abt_bufm met hold after CTS and global routing, detailed routing not finished | every net routed, no DRC violation, no negative slack at WC and BC | `bash syn/run_pnr.sh <unit>` (`make pnr` runs all eleven) |
| abt_top at the layout sizes, synthesized, on `a35bc26` (the RTL of this version) | 200,564 cells, 32 of them macros, 12 minutes, 0.8 GB | | `make gates` |
| Gate level, reset from X (netlist in Icarus): control outputs known from the third reset cycle, ingress and APB held | 824 checks passed, 56 cycles, on `a35bc26` | every control output known | `make gates` |
| Gate level, one-block test with traffic both ways (netlist in Verilator) | 43 checks passed, 2,892 cycles, the same as the RTL, on `a35bc26` | passes one top-level test | `make gates` |
| Mutants of the table | 27 killed, 6 proved equivalent with eqy, 0 waived, of 33 rows | 30 killed, at most 2 waived | `make mutants` |
| Reported faults (`dv/mutants/reported.tsv`), each caught at the ports of abt_top | 3 of 3 killed | each killed | `make mutants` |


## Known issues

These stand as of this version. Each is a line and a reason.

- hold makes the late test once, at admission. A frame that waits behind a sweep and its queue after a giant step can be released later than LATE_TOLERANCE and is counted as a late release, not as a late drop. doc/units/hold.rst states the bound.
- The hold sorter key drops the fraction bits of S, so frames due in the same nanosecond leave in insertion order.
- The hold proofs in `make formal` are bounded at depth 33, which reaches two releases, both after a forward step. Three releases, the third after a backward step, are reached only by the witness of the `release` task at step 36, so no proof in `make formal` checks the properties at a third release. From step 31 on each step roughly doubles the proof time, and `steps_deep` in `make formal-long` (depth 37) did not finish within its hour, which counts as a failure. That task found a frame lost after a forward step just over a turn, which is fixed and covered by hold_stale_pair; it had reached step 35 on the fixed design with no counterexample.
- The bufm proof is bounded (depth 24 in `make formal`, 30 in `make formal-long`). abc pdr on the joined property stayed undecided after 18 minutes of CPU time, so `make formal-long` fails on it.
- The hold pipeline model in `make model` has two frames and steps of fixed sizes up to two turns, at most one of each size in a run, and never a backward step together with a turn or giant step. The ahead configuration (three steps of 0.875 turns) and the records configuration ran past five minutes after being cut down and are in the long set, so `make model` does not check them; the hold_ahead_steps and hold_floor_record unit tests cover those cases. Two faults planted in the model (a lag sweep without the due test, a drain that ends early) were not found within 240 s each, and the model reads the slot entry on every admission, so it could not show the lost frame that the proof found.
- egate's guard band assumes that the MAC takes beats at 10 Gb/s pace. With a bursty MAC a frame can end a few ns after its gate closes.
- After a forward step under a turn, a frame whose slot lies a turn or more ahead of the lagging loader waits in admission, and `seq_hold_ready` stays low for up to about 2,000 cycles (1,810 measured in hold_ahead_steps). Frames queue in bufm meanwhile, so none is lost.
- hold's step-to-ready bound of 12,000 cycles, and with it the 13,500-cycle bound on a step's wait, is measured (11,189 cycles at most), not proven, and holds for a LATE_TOLERANCE of up to 20 us.
- The hold unit testbench keeps its random frames 8 us from the policy thresholds, because the unit judges a frame when it enters stage H, which can follow a walk's admission stall.
- The step tests of `abt_tb_tests_handshake.svh` and `abt_tb_tests_steps*.svh` write steps through their own writer, so the reference model's wait check does not see their writes. Each test checks the waits itself against the interface's bound. The model still needs forward steps announced about 400 cycles ahead, and a step too small to show at `time_o` is taken as applied when STEP_PENDING reads 0.
- csr refuses a strobing write whose earlier strobe is still on its way to tbase, but no APB access can reach that case with one wait state, so that term of the refusal is not exercised.
- steps_load_sweep runs the radio at line rate only for the 40 us around the load, because 60-byte held frames at line rate fill `m_eth` and a longer burst trips the release bound for reasons unrelated to steps.
- The strict-priority check at `m_radio` looks four frames back with the interface's 29-cycle bound, so an overtaking within that bound is not flagged.
- The scheduled reservation of 1,612 cells leaves 2 cells to spare in hop_sched_bunch (model peak 1,610). Scheduled frames bunched behind two jumbos in a row at the sending end, or more than 2 Gb/s of scheduled traffic, are not covered.
- The top-level model takes a sequence decision's time at the frame's arrival, a few cycles before the block does, so seq_timeout_load keeps every frame at least 3 us from a timeout slice boundary.
- Counter saturation is checked only in the csr unit testbench (SEQ_GAP). The stamp's 16-bit sequence wrap is reached at the top level only by hop_seq_wrap in `make test-long` (about 10 minutes), because software has no way to start a stream's number near the wrap. CI covers the receiving window across the wrap (seq_wrap_window) and the stamp unit's wrap (stamp_seq_wrap). No top-level test reaches 2^32 events.
- A coverage build can take a different random path from a plain build of the same test, so a test must pass on both. `make test` runs the coverage builds and the mutants run the plain ones.
- The Ethernet stream CAM is about 120,000 cells.
- abt_egate (54,607 cells alone) is past what one layout run takes here, so `make pnr` lays it out as its four submodules (`syn/README.md`, abt_egate in parts). No run checks the paths between the parts, whose ports get the SDC's 556 ps budget. The worst such path crosses tx, select and queue and had +527.9 ps before placement in a hierarchical synthesis on `a35bc26`.
- Changing a class reservation while the direction holds cells can leave more than 1,901 cells charged, so a frame within its quota can then find no cell and be dropped as no buffer until the direction drains. The register map states this outcome and says to change reservations only while the direction is idle, and the RTL does not enforce it. e2r_reserve_change and r2e_reserve_change check the outcome, and the bufm checker's reserve properties are off from such a change until every cell is free again.
- Outside e2r_quota_exact, the top-level scoreboard marks frames near their quota as possibly refused with an 8-cell margin, so admission over quota is checked exactly only in that test, with `m_radio` stopped. The hold model also counts frames that the quota may refuse in its slot counts and largest admitted release time.
- Unless a test sets `step_checks`, the scoreboard does not check the release of a held frame due within one step size after a forward step.
- `make pnr` fails on abt_bufm. Its layout on `2bc8199` (40% core, `clk` fixed at the middle of the bottom edge, hold buffer limit 50%) met hold after CTS with 15,365 hold buffers and after global routing, with worst setup +553.4 ps at WC and no slew or load violation, but its detailed routing needs about 17.5 GB. It was ended for lack of memory in its first pass, and a second attempt from the same global route still had 1,964 violations in its second pass when it was stopped, so abt_bufm has no routed database, DRC count or extracted slack. The other ten designs meet the pass rule, each in its own `bash syn/run_pnr.sh` run with one to four cores, and plain `make pnr` (four cores, one design after another) has not been run whole on this version.
- The layouts of abt_tbase, abt_parse, abt_seq and `abt_egate_tx` (on `f8cecf4`) and of abt_csr (on `c19b821`) were read by the earlier pass rule, without the checks for unclocked or unconstrained endpoints, missing port delays and nets without extracted parasitics. Their RTL and settings are unchanged, and those checks pass on their synthesized layout-size netlists, but the layouts have not been run again.
- Detailed routing of abt_hold peaks at about 18 GB, so `make pnr` must run alone on a machine of 24 GB.
- The minimum input delay of 56 ps is taken from the ideal clock, while a unit's flops are clocked 175 to 450 ps later at WC, so the hold repair pads nearly every input path: 10,303 buffers in abt_hold and 15,365 in abt_bufm. These chains cost setup slack on the same paths, and `abt_egate_gcl` has only +117.1 ps of setup slack at WC, on a path from `csr_qbv_ctl` through about 14 hold buffers into its run table.
- abt_reset_sync and the glue logic of abt_top and abt_egate (four AND gates) are in no layout run (`make pnr` checks that every other module of `rtl/abt_top.f` is).
- The fakeram macros have one Liberty file, used at both corners, so macro timing is the same at WC and BC, and the ports of a unit run have no driving cell or load in `constraints.sdc`.
- While a change is pending, a frame that starts before the switch must also fit the running list, so a window that spans the switch (open at the end of the running list and at the start of the new one) is not used across the switch. Such a frame starts at the switch instead.
- The gate model's check of frames chosen before a request (`judge_from_request`) takes a frame that arrived before a request as chosen before it, so it can flag a frame that was chosen after the request and rightly runs past the switch. The egate and gate tests that set it pass, and gates_moved_random leaves it off because its random traffic met such a false failure.
- The top-level board bounds a held frame's time from commit to its first beat by MAX_HOLD plus a slot, which counts time spent behind a closed gate and a backlog of its class. gates_moved_random therefore sends no held frames.
- The gate-level traffic run is in Verilator, so X during traffic is not checked, and the netlist is the synthesized one at the layout sizes and zero delay, not a routed one.
- Only small_table_range, gates_first_request_small and gates_before_switch_small run at the layout sizes. In gates_before_switch_small the 512 cells run out behind closed gates after the switch, so 18 frames are refused for lack of buffer (4 at full size) and are not checked against the list. The other top-level tests use the full-size figures of the package (cells, the reservation sum of 1,901, the class 7 reservations of 1,404 and 1,612, the wheel turn) and run only at full size. The csr bound checker also takes its reservation-sum limit from the package, so at 512 cells it allows 1,901 cells instead of 365.
- A flop that has lost its reset value is found only where one of the five power-up patterns of the powerup runs makes it matter. The fault r03 (the free arbiter's round-robin pointer without its reset value) is killed from all zeros and from seed 2, and passes from all ones and from seeds 3 and 4.
- `make mutants` does not run a row's tests on the unchanged tree first, so a test that failed without any fault would kill every row that names it. CI runs `make test` before `make mutants`, which fails on such a test.
