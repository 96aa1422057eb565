# Synthesis

We synthesize Albaldah-TSN onto ASAP7 with Yosys, which reads the RTL through the slang front end, and we time the netlist with OpenSTA at the slow corner. The clock is 360 MHz (2.778 ns). The OpenROAD flow in `$FLOW_HOME` does the synthesis. `config.mk` configures it, `run_synth.sh` drives it, and `sta.tcl` does the timing.

## Running

| Command | Top | Build folder |
|---|---|---|
| `make synth` | `abt_top` | `build/synth/` |
| `bash syn/run_synth.sh abt_egate` | one unit (here `abt_egate`) | `build/synth-egate/` |

The script first copies `rtl/` into the build folder and synthesizes that copy, so the RTL can be edited during a run. The full design reads every file in `rtl/abt_top.f`. A unit run reads the packages, `rtl/common/` and the unit's own files from that list. A unit that is not listed yet is read from `rtl/<unit>*.sv`. Make variables given after the unit name are passed on to the flow (for example `SYNTH_MEMORY_MAX_BITS=16384` for a diagnostic run).

When it is done, the script prints the cell and macro counts, the worst slack, the total negative slack, the number of failing endpoints and the worst path into each unit. `timing.rpt` in the build folder contains the full worst path into each unit, and `paths.rpt` lists up to 500 failing endpoints. The script exits non-zero if synthesis fails, if the netlist is missing, or if the timing report is missing or incomplete. Negative slack alone does not stop it.

## Constraints

| Item | Value |
|---|---|
| Clock `clk` | 2,778 ps |
| Input delay on every input except `clk` | 556 ps maximum, 56 ps minimum |
| Output delay on every output | 556 ps maximum, -56 ps minimum |
| Libraries | ASAP7 RVT SS and the fakeram models (corner WC) |
| Endpoints | register D pins, macro inputs, outputs |

Synthesis timing uses the maximum delays. The minimum delays matter for hold after clock tree synthesis, where the negative output delay stands for the hold time of the neighbour's flop. Before placement the resets are not buffered yet, so the recovery checks on the SETN and RESETN pins are left for after placement. At the top, `rst_n` is a false path because it only reaches the asynchronous pins of the reset synchronizer. In a unit run, `rst_n` comes from that synchronizer and is timed.

## Memories

The flow stops on any inferred memory of more than 4,096 bits. `rtl/common/abt_ram_sp.sv` maps such arrays onto fakeram7_256x256, fakeram7_2048x39 and fakeram7_256x32 and keeps smaller arrays in flops. A wide array goes onto 2048x39 columns where that takes fewer macros (bufm's 4,096 x 256 data RAM takes 14 of them instead of 16 256x256 macros). A user that takes read data only in the cycle after the read sets `HoldReadData` to 0, which leaves out the wrapper's hold register. The slang front end treats the macros as black boxes, and their LEF and Liberty files are given to the flow. A large table that must stay in flops (such as the stream CAM in `abt_parse_cam`) has to be declared as a packed array. Yosys turns an unpacked array with an indexed write into a memory, and the flow would then refuse it.

## Reading the report

The netlist is flat, but every flop keeps its instance path as a dotted prefix (`u_egate.u_queue.enq_entry_q[63]`). The report groups endpoints by the first part of that prefix, which is the unit at the top and the submodule in a unit run.

A path through a high-fanout net often shows a chain of BUFx2 cells, each driving ten loads. The technology mapper builds these chains, and the floorplan step removes them and rebuffers the net. The figures here are therefore pessimistic for such nets, but a register that drives hundreds of loads is still worth duplicating in the RTL.

## Results

Measured with `make synth` on `e680815`, whose RTL was last changed in `a35bc26` (2026-12-22) and is that of this version, at the slow corner before placement. Here and below, a run's version is the last commit that changed the RTL it read, which for a unit run means the unit's own files, the packages and the wrappers it instantiates. Slack is in picoseconds. The run took 16 minutes with `NUM_CORES=2` and peaked at 1.3 GB.

| Design | Cells | Macros | Worst slack | TNS | Failing endpoints |
|---|---|---|---|---|---|
| `abt_top` | 332,804 | 56 | +854.6 | 0 | 0 |

Worst path into each unit of the full design, from the same run:

| Unit | Endpoints | Worst slack | Worst path |
|---|---|---|---|
| (outputs) | 266 | +948.4 | egress ready FIFO read pointer to `m_eth_tdata` |
| u_csr | 2,722 | +854.6 | `penable` to the SEQ_GAP counter in `u_counters` |
| u_e2r_bufm | 4,109 | +1,239.8 | `u_admit.u_end_fifo` count to `u_admit.apply_reserve_q` |
| u_e2r_parse | 17,879 | +1,277.3 | CAM lookup key to a group result |
| u_egate | 8,416 | +1,042.0 | `u_select.ahead_q` to `u_select.total_q` |
| u_hold | 5,842 | +1,095.2 | next RAM read data to a sorter entry |
| u_r2e_bufm | 4,291 | +1,201.1 | `u_admit.u_end_fifo` count to `u_admit.apply_action_q` |
| u_r2e_parse | 2,260 | +1,607.9 | header register to the frame-end stage |
| u_reset_sync | 2 | +2,648.8 | first to second synchronizer flop |
| u_seq | 3,903 | +1,098.4 | state RAM read data to the scrub's age compare |
| u_stamp | 6,791 | +1,705.8 | trailer preparation to the sequence counter flops |
| u_tbase | 2,351 | +1,154.3 | `slew_rate_q` to `slew_low_q` |

`bash syn/run_synth.sh <unit>` gives the same report for one unit alone. The table gives such runs, each on the version in its row, and the total negative slack was 0 in every one. The RTL of bufm and hold has changed since their runs.

| Unit | Size | RTL | Cells | Macros | Worst slack |
|---|---|---|---|---|---|
| `abt_bufm` | full | `0112e71` (2026-12-20) | 19,495 | 19 | +1,272.9 |
| `abt_bufm` | layout (`LAYOUT_SIZES=1`) | `0112e71` (2026-12-20) | 20,188 | 9 | +1,311.6 |
| `abt_egate` | full | `a35bc26` (2026-12-22) | 54,607 | 6 | +770.7 |
| `abt_hold` | full | `ee469c0` (2026-12-20) | 29,187 | 5 | +1,414.7 |

## Layout

`make pnr` lays the design out with the stock OpenROAD flow in `$FLOW_HOME`, from the same `config.mk` and `constraints.sdc` as synthesis. On this machine detailed routing needs 4 to 18 GB for one unit of 9,000 to 40,000 cells, and a unit of 30,000 cells takes two to three hours on two cores, so the full block (see the synthesis results above) cannot be laid out whole. abt_top therefore has three size parameters, with the full sizes as defaults, and `LAYOUT_SIZES=1` sets them for every layout and gate-level build.

| Parameter | Full size | Layout build |
|---|---|---|
| `NumCells` (buffer cells per direction) | 2,048 | 512 |
| `NumSlots` (wheel slots) | 2,048 | 2,048 |
| `NumStreams` (stream table entries) | 256 | 16 |

The wheel keeps its 2,048 slots because the slot table is one 2048x39 macro at either size, and fewer slots would also force smaller hold range reset values. 512 cells keep every cell-indexed RAM above 4,096 bits, so they stay macros instead of turning into flops.

Even so, abt_top at these sizes synthesizes to about 200,000 cells (see the gate-level results). Most of the logic does not scale with the three sizes: egate's per-class gate datapaths, the CAM's compare logic and the wide datapath registers. So `make pnr` lays the block out unit by unit, each unit at the layout sizes from the same config and SDC. `bash syn/run_pnr.sh abt_stamp` lays out one unit in `build/pnr-stamp/`, and `make pnr` runs every design in `PNR_UNITS`, one after another. The script copies `rtl/` and `syn/` into the build folder first, because the flow reads the config again at every step. `LAYOUT_SIZES=1` reaches a unit run through `VERILOG_TOP_PARAMS`, and slang sets the parameters that the unit has and ignores the others. abt_seq keeps all 256 streams in its layout run, because at 16 streams its state RAM falls under the macro size and goes into flops, which makes the unit larger than at full size.

Before the layouts, `make pnr` runs `bash syn/run_pnr.sh --cover` on the list. It fails if a module of `rtl/abt_top.f` is not contained in one of the designs. Only the glue of abt_top, its reset synchronizer `abt_reset_sync` (two flops) and the glue of abt_egate are in no layout run.

### Floorplan

Every unit is placed in a core filled to 40%. The 2048x39 macro is 167 um tall, and a square core at 40% is taller than that for hold (five of them) and bufm. stamp has only one, so its core has an aspect ratio of 3 (height over width), and `abt_egate_queue`, which is nearly all macro area, has 1.2. A larger core does not help these units. At the 12% that they once had, the dies were 300 to 540 um wide, the register clock arrived up to 670 ps after the clock port at WC, and detailed routing took 9 GB for a unit of 6,000 cells. bufm's macros get a 5 um halo, because with 2 um the macro placer leaves a 1 um channel between them that the power grid cannot fill. The pin placer put bufm's `clk` in a corner of the die, so `clock_pin_bottom.tcl` fixes it at the middle of the bottom edge, nearer the root of the register tree.

### Hold at the input ports

The minimum input delay of 56 ps is measured from the ideal clock edge at the port, while the clock reaches a unit's flops after the insertion delay of its tree (about 175 ps at WC in `abt_egate_select`, 320 to 450 ps in the larger units). Every flop that captures an input port through a few gates therefore needs a hold chain after CTS, and the flow's repair after CTS adds most of a unit's hold buffers there: 2,557 in `abt_egate_select`, 3,853 in `abt_egate_gcl` and 10,303 in abt_hold, for example. In the assembled chip the neighbour's flop is clocked by the same tree, so most of these chains would not be needed, but the unit runs are signed off against the constraints as they stand. Where the chains need more buffers than the repair's default limit of 20% of the instances, `hold_buffer_limit.tcl` wraps the flow's repair helper to pass a higher `-max_buffer_percent` (`HOLD_BUFFER_PERCENT`: 40% for `abt_egate_select` and abt_hold, 50% for bufm). `abt_egate_select` also clusters up to 70 sinks per leaf buffer, which takes one branch level out of its clock tree and about 400 buffers out of its repair. Note that the chains on input paths also cost setup slack. In `abt_egate_gcl` the worst setup path (+117 ps at WC) runs from `csr_qbv_ctl` through about 14 hold buffers into the run table.

The flow repairs hold twice before detailed routing, after CTS and after global routing, on estimated parasitics. It aims 25 ps above zero (`HOLD_SLACK_MARGIN`), and 75 ps at the input pins of a macro. CTS gives the macros their own clock branch and balances it with delay buffers against the register clock latency as estimated. In an earlier layout of abt_stamp the estimate put that latency about 50 ps too high, so the macro clock arrived later than planned, and hold into the macro pins came out 40 to 62 ps worse after extraction than the repair saw. That layout had a square core at 12%, whose macro branch needed 9 delay buffers. In the present narrow core it needs 3, and hold into the link RAM pins lost only about 10 ps after extraction (+68 ps at BC). So `macro_hold_on.tcl` puts a hold uncertainty of `MACRO_HOLD_MARGIN` (50 ps) on every macro clock pin before each of the two repairs (`hold_buffer_limit.tcl` sources it), and `macro_hold_off.tcl` removes it before the stage writes its SDC. Note that the flow writes its reference SDC `updated_clks.sdc` before the hook runs, so that file keeps the uncertainty. For abt_csr the flow's slew and load repair aims 10% inside the limits (`SLEW_MARGIN` and `CAP_MARGIN`), because its first run under the slew check left 14 input pins up to 6.2 ps past the 320 ps slew limit after extraction.

### Pass rule

When the flow is done, the script reads its final report, the router's DRC report and log, and the figures that `pnr_report.tcl` takes from the final database with the extracted parasitics. It stops if any of these or any section in them is missing, and a figure that is not a plain number fails the unit. `pnr_report.tcl` times the layout against the build's own copy of `constraints.sdc`, not the SDC that the flow wrote, so nothing that a step or hook changed on the way reaches the figures. A unit passes when:

- every signal net is routed and the router leaves no DRC violation,
- neither setup nor hold slack is negative at the WC or the BC corner,
- no net is past the max slew or max capacitance limit, in the final report or on the extracted parasitics,
- OpenSTA's timing checks find no unclocked register, unconstrained endpoint or other constraint problem, and every port but `clk` has its own minimum and maximum delay on both edges,
- every driver with a load has extracted parasitics for all its loads.

We fail a unit on slew and load because the slack of a net past either limit is extrapolated beyond the library tables, and on a missing delay or parasitic because such a path would drop out of the timing or be timed with pin loads alone.

### abt_egate in parts

abt_egate alone has more than 50,000 cells (see the unit synthesis above), too many for one layout run here, so `make pnr` lays it out as the four submodules that it instantiates. Each part is laid out from the same config and SDC and must meet the same pass rule as a unit. `bash syn/run_pnr.sh abt_egate_gcl` lays out the gate list in `build/pnr-egate_gcl/`, and `run_synth.sh` takes a submodule the same way. A submodule run reads the packages, `rtl/common/` and every file of its unit, which is named by the first two parts of the module name (`abt_egate` here), and makes the submodule the top. `LAYOUT_SIZES=1` reaches `abt_egate_queue` and `abt_egate_select` through their own `NumCells`.

The hierarchy is shown below with the figures of each module synthesized alone (`bash syn/run_synth.sh <module>`, full size, slack in picoseconds at the slow corner), all on `814970c` (2026-12-21) except `abt_egate_gcl`, which was run again on `a35bc26` (2026-12-22) after its settled output changed. The RTL of the other modules is unchanged since `814970c`. No run had a failing endpoint.

| Module | Instance in abt_egate | Cells | Macros | Worst slack | Layout run |
|---|---|---|---|---|---|
| `abt_egate_gcl` | `u_gcl` | 30,451 | 3 | +912.4 | `abt_egate_gcl` |
| `abt_egate_list` | `u_gcl.u_list` | 309 | 2 (256x32) | +1,490.9 | in `abt_egate_gcl` |
| `abt_egate_switch`, with `abt_egate_remainder` | `u_gcl.u_switch` | 4,723 | 0 | +1,133.1 | in `abt_egate_gcl` |
| `abt_egate_engine`, with `abt_egate_lookup` | `u_gcl.u_engine` | 7,868 | 0 | +1,062.7 | in `abt_egate_gcl` |
| `abt_egate_runs` | `u_gcl.u_runs` | 9,444 | 1 (256x256) | +1,336.7 | in `abt_egate_gcl` |
| `abt_egate_queue` | `u_queue` | 6,178 | 3 (2048x39) | +1,022.0 | `abt_egate_queue` |
| `abt_egate_select` | `u_select` | 8,651 | 0 | +1,112.8 | `abt_egate_select` |
| `abt_egate_tx` | `u_tx` | 13,930 | 0 | +1,406.9 | `abt_egate_tx` |

At the layout sizes the queue has 5,966 cells and the same macros, and the select has 8,651 cells. The other parts have no size parameter. The four parts alone add up to 59,210 cells, more than abt_egate flat, because a flat synthesis can merge and remove logic across the submodule boundaries. The gate list is the largest run. About 8,100 of its cells are its own logic, which merges the two lists across a pending switch for selection, and the rest are its four submodules.

No run lays out abt_egate's own logic. That is four AND gates that hold off the seq and hold handshakes until initialization is done, and a hierarchical synthesis of abt_egate (`SYNTH_HIERARCHICAL=1`) leaves exactly these four cells at its top. Nothing checks the wiring between the parts or the timing of paths that cross them, because every part's ports get the SDC's 556 ps budget instead. Some paths cross three parts in one cycle, for example from tx's ready FIFO through `tx_room`, the selection and the queue to `seq_egate_ready`. The worst of them had +527.9 ps of slack in a hierarchical synthesis on `a35bc26`, before placement.

### What the layout build changes for software

Pointer widths and register layouts are those of the package, so software sees the same map. A few values differ.

| Item | Full size | Layout build |
|---|---|---|
| E2R_FREE_CELLS and R2E_FREE_CELLS once initialized | 2,048 | 512 |
| Largest sum of reservations in one direction | 1,901 cells | 365 cells |
| Scheduled-class reservation after reset, Ethernet to radio and radio to Ethernet | 1,404 and 1,612 cells | 182 cells each |
| Stream table index that a table CTRL write accepts | 0 to 255 | 0 to 15, a larger one is refused with `pslverr` |
| Trailer stream index that can have a valid entry | 0 to 255 | 0 to 15, others are dropped as unknown stream |

The reset reservation becomes half of the reservable cells because 1,404 cells do not fit, and a reservation of all 365 would leave best effort no shared cells at all.

### What the layout build leaves untested

The layout build does not contain the 14 2048x39 data macros per direction and their two-way bank select (it uses four 256x256 banks), the 256-entry CAM (at 16 entries its second stage chooses among a single group), seq's state RAM as a macro (at 16 streams it is in flops, which makes seq larger than at full size), and stamp's 4,096 bits of sequence counters in flops. Because the layout runs unit by unit, nothing checks the wiring between units or the timing of paths that cross them. Each unit port gets the SDC's 556 ps input and output budget instead.

### Results

Every run below was made with `bash syn/run_pnr.sh <unit>` and the `NUM_CORES` in its row, on the version in its row, whose RTL and settings of that unit are those of this version. Slack is in picoseconds from the extracted parasitics of the final database, the total negative slack was 0 in every run, and no run had an unrouted net, a router DRC violation or a net past the slew or load limit. `make pnr` itself, which runs the eleven designs one after another with `NUM_CORES=4`, has not been run whole on this version.

| Design | Version | Cores | Flow time | Standard cells | Macros | Standard cell area | Die area | Signal nets | Setup WC | Setup BC | Hold WC | Hold BC |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `abt_tbase` | `f8cecf4` | 2 | 68 min | 18,016 | 0 | 2,447 um² | 5,735 um² | 20,688 | +1,397.3 | +1,848.9 | +56.8 | +22.2 |
| `abt_parse` | `f8cecf4` | 2 | 64 min | 12,894 | 0 | 1,837 um² | 4,409 um² | 13,175 | +1,504.0 | +1,890.8 | +70.9 | +38.5 |
| `abt_seq` | `f8cecf4` | 3, then 4 | 84 min | 30,366 | 4 (256x32) | 4,176 um² | 13,455 um² | 31,154 | +1,033.8 | +1,611.6 | +80.0 | +35.6 |
| `abt_csr` | `c19b821` | 4 | 43 min | 22,798 | 0 | 2,918 um² | 6,514 um² | 25,962 | +1,100.0 | +1,791.7 | +68.3 | +30.0 |
| `abt_egate_tx` | `f8cecf4` | 2 | 71 min | 15,555 | 0 | 2,086 um² | 5,025 um² | 16,202 | +923.5 | +1,477.8 | +87.8 | +42.8 |
| `abt_egate_gcl` | `e680815` | 2 | 151 min | 34,162 | 3 (two 256x32, one 256x256) | 4,500 um² | 19,562 um² | 37,489 | +117.1 | +1,164.5 | +72.5 | +32.1 |
| `abt_egate_queue` | `0b7468e` | 1 | 106 min | 8,575 | 3 (2048x39) | 1,009 um² | 28,038 um² | 9,552 | +595.6 | +1,153.6 | +101.8 | +46.8 |
| `abt_egate_select` | `2bda220` | 1 | 58 min | 12,114 | 0 | 1,453 um² | 3,205 um² | 14,198 | +1,030.0 | +1,363.4 | +47.1 | +24.7 |
| `abt_hold` | `1816384` | 2 | 165 min | 39,097 | 5 (2048x39) | 5,266 um² | 54,225 um² | 42,960 | +940.6 | +1,663.7 | +53.2 | +17.9 |
| `abt_stamp` | `492e989` | 2 | 153 min | 18,742 | 1 (2048x39) | 2,532 um² | 14,729 um² | 19,503 | +1,314.3 | +1,525.3 | +74.6 | +33.7 |
| `abt_bufm` | `2bc8199` | 2 | not finished | | 10 (six 2048x39, four 256x256) | | | | | | | |

The versions are those of the runs. The RTL of every unit in the table is that of this version, and so are its settings in `config.mk`, with one exception in name only: abt_hold ran with a copy of `hold_buffer_limit.tcl` under another name and variable, which passed the same limit to the same repair. The runs on `f8cecf4` and `c19b821` (tbase, parse, seq, csr and `abt_egate_tx`) were read by the earlier pass rule, which had the routing, DRC, slack and slew and load checks but not the constraint, port-delay and parasitic checks. They have not been laid out again. OpenSTA's constraint and port-delay checks found no problem on the synthesized layout-size netlists of these five units. The other five layouts were read by the present `pnr_report.tcl`, with every check of the pass rule. `abt_egate_select` was laid out again on `2631c36`, whose select settings are those of `2bda220`, and gave exactly the same figures under the present rule.

Memory was short while several units routed at once, so the routers of some runs were paused or ended and restarted. Their flow times include the pauses: stamp waited about 90 minutes and hold about 8. The detailed routing of seq and of the second select run was started again from the same run's global route. Detailed routing peaked at about 18 GB for abt_hold, 17 GB for abt_bufm, 12 GB for `abt_egate_gcl` and 9 GB for `abt_egate_queue`, so on a machine of 24 GB `make pnr` must run alone.

abt_bufm misses. Its run on `2bc8199` met hold after CTS with 15,365 hold buffers (worst setup +690.7 ps at WC) and after global routing with 276 more (worst setup +553.4 ps), with no slew, load or fanout violation. Its detailed routing was ended for lack of memory at 40% of its first pass. A second detailed routing from the same global route, with four cores, peaked at about 17.5 GB and still had 1,964 violations in its second pass after 55 minutes. It was not run to the end, so abt_bufm has no routed database and no extracted figures. On its first attempt in this version, with the earlier 12% core, it stopped in CTS at the repair's buffer limit with -547 ps of hold slack left.

## Gate-level simulation

`make gates` checks the netlist of abt_top at the layout sizes, synthesized with the config of `make pnr` (`LAYOUT_SIZES=1`). It runs two testbenches on that netlist, a reset from X in Icarus and a short run with traffic both ways in Verilator, and runs both on the RTL first. A failure on the netlist that the RTL run does not show is a gate-level finding.

The netlist is synthesized into `build/gate/synth/` and kept there as `netlist.v`. A later run reuses it as long as `rtl/abt_top.f`, the files it lists, `config.mk` and `constraints.sdc` are unchanged, so after a merge `make gates` synthesizes again by itself. `NETLIST=<file>` uses a netlist made elsewhere the same way.

| Step | Testbench | Simulator and cells |
|---|---|---|
| Reset from X | `dv/gate/abt_gate_reset_tb.sv` | Icarus, ASAP7 RVT cell models with `empty.v` |
| Traffic both ways | `dv/gate/abt_gate_tb.sv` | Verilator, cells read from the Liberty files |
| Both on the RTL | the same two, with `RTL` defined | Verilator |

The macros take our own fakeram models from `rtl/ram_models/` in every step.

### Reset from X

The cell models start every flop at X. The testbench holds `rst_n` low for 8 cycles and then runs 48 more. From the third reset cycle on, at every falling clock edge, each of `s_eth_tready`, `s_radio_tready`, `m_radio_tvalid`, `m_radio_tlast`, `m_eth_tvalid`, `m_eth_tlast`, `m_eth_tuser`, `pready`, `pslverr` and `irq` must be 0 or 1, and `time_o` and any egress beat with tvalid high must be known. Both ingress ports offer a beat and an APB read of STATUS waits from the first cycle on. Ingress tready, `pready` and `irq` must stay low for the whole run, because initialization takes about 2,100 cycles, and both egress tvalid must be low while `rst_n` is.

### Traffic both ways

Verilator cannot read the UDP tables of the ASAP7 cell models. Yosys therefore reads the cells from the slow-corner Liberty files (`read_liberty -ignore_miss_func`), flattens the netlist and writes it out as plain logic, and Verilator compiles that. Every flop starts at a random value (`+verilator+rand+reset+2`, seed 1). Verilator is two-state, so this step does not look for X.

The testbench sets up one stream in each stream table over APB, checks that a table index of 16 is refused, and sends one discarded frame into each ingress port. Five Ethernet frames of 60 to 513 bytes follow, three of them in the stream, and each must leave on `m_radio` with its trailer. The testbench computes the trailer and its CRC-16/CCITT-FALSE itself, with the sequence number counted per stream and 0xFFF for frames of no stream. At the same time four radio frames of an unheld stream, with valid trailers and sequence numbers 0 to 3, must leave on `m_eth` without their trailer. Both egress ports see random backpressure. At the end every drop counter must read 0, except the two start-up discard counters, which must read 1.

### Pass and fail

Each step prints its check and cycle counts, and the target ends with `make gates: PASS` or `make gates: FAIL`. A missing tool or netlist, a build error, a log without its PASS line and a time-out are failures. The limits are 90 minutes for synthesis, 30 for each Icarus step, 60 for each build and 30 for each simulation. `SYNTH_LIMIT`, `ICARUS_LIMIT`, `BUILD_LIMIT` and `RUN_LIMIT` (in seconds) override them, and `GATE_JOBS` sets the compile jobs (4 by default).

### Results

Measured with one `make gates` on `a35bc26` (2026-12-22), whose RTL is that of this version, on a machine shared with two synthesis runs and top-level simulations.

| Step | Result | Checks | Cycles | Wall time |
|---|---|---|---|---|
| Reset, RTL in Verilator | pass | 824 | 56 | 23 s |
| Traffic both ways, RTL in Verilator | pass | 43 | 2,892 | 22 s |
| Synthesis of abt_top at the layout sizes | 200,564 cells, 32 of them macros | | | 12.4 min, 0.8 GB peak |
| Reset from X, netlist in Icarus | pass | 824 | 56 | 74 s, of which 32 s compiling |
| Traffic both ways, netlist in Verilator | pass | 43 | 2,892 | 6.2 min (flatten 1.4 min, build 4.7 min) |

The whole target took about 21 minutes, and the netlist took exactly as many cycles as the RTL. The flattening and the Verilator front end each peak at about 3.7 GB, one after the other.

On the netlist of `2569fa5` (2026-12-20), which had 294,720 cells, the traffic run also passed with seeds 2 to 4, and both netlist checks were run on faulty copies outside the target. With `rst_n` high for the first 8 cycles, the reset testbench found every control output and `time_o` at X on the netlist. With one OR gate before the flop of `m_radio_tdata[12]` changed to an AND in the flattened netlist, the traffic testbench failed on every `m_radio` frame (5 errors).

### What is not run

The traffic testbench does not run on the netlist in Icarus, which simulates well under one cycle a second at this size. So nothing checks X during traffic, and an X that Icarus would show can turn into either value in Verilator. The netlist is simulated at zero delay without SDF, and it is the synthesized one, because abt_top has not been laid out whole. The full-size design has no gate-level run, so the parts that the layout build leaves out (see above) are checked only in RTL.
