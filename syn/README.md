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
| Input delay on every input except `clk` | 556 ps |
| Output delay on every output | 556 ps |
| Libraries | ASAP7 RVT SS and the fakeram models (corner WC) |
| Endpoints | register D pins, macro inputs, outputs |

Before placement the resets are not buffered yet, so the recovery checks on the SETN and RESETN pins are left for after placement. At the top, `rst_n` is a false path because it only reaches the asynchronous pins of the reset synchronizer. In a unit run, `rst_n` comes from that synchronizer and is timed.

## Memories

The flow stops on any inferred memory of more than 4,096 bits. `rtl/common/abt_ram_sp.sv` maps such arrays onto fakeram7_256x256, fakeram7_2048x39 and fakeram7_256x32 and keeps smaller arrays in flops. The slang front end treats the macros as black boxes, and their LEF and Liberty files are given to the flow. A large table that must stay in flops (such as the stream CAM in `abt_parse_cam`) has to be declared as a packed array. Yosys turns an unpacked array with an indexed write into a memory, and the flow would then refuse it.

## Reading the report

The netlist is flat, but every flop keeps its instance path as a dotted prefix (`u_egate.u_queue.enq_entry_q[63]`). The report groups endpoints by the first part of that prefix, which is the unit at the top and the submodule in a unit run.

A path through a high-fanout net often shows a chain of BUFx2 cells, each driving ten loads. The technology mapper builds these chains, and the floorplan step removes them and rebuffers the net. The figures here are therefore pessimistic for such nets, but a register that drives hundreds of loads is still worth duplicating in the RTL.

## Results

Measured with `make synth` at the slow corner, before placement. Slack is in
picoseconds. The run took 16 minutes on a machine shared with simulations.

| Design | Cells | Macros | Worst slack | TNS | Failing endpoints |
|---|---|---|---|---|---|
| `abt_top` | 372,732 | 62 | +744.3 | 0 | 0 |

Worst path into each unit of the full design, from the same run:

| Unit | Endpoints | Worst slack | Worst path |
|---|---|---|---|
| u_csr | 2,723 | +744.3 | `penable` to a counter of `u_counters` |
| u_e2r_bufm | 9,249 | +961.2 | read row register to the data RAM address |
| (outputs) | 266 | +980.8 | egress ready FIFO pointer to `m_eth_tdata` |
| u_egate | 10,640 | +1,084.7 | seq's egate FIFO pointer to the queue entry register |
| u_tbase | 2,266 | +1,088.6 | slew rate to the slew accumulator |
| u_hold | 5,840 | +1,107.9 | next RAM read data to a sorter entry |
| u_r2e_bufm | 10,492 | +1,107.9 | end FIFO count to the admission action |
| u_seq | 3,580 | +1,175.1 | state RAM read data to the elapsed-time register |
| u_e2r_parse | 17,879 | +1,234.8 | CAM lookup key to a group result |
| u_r2e_parse | 2,260 | +1,664.1 | header register to the frame-end stage |
| u_stamp | 6,791 | +1,667.2 | trailer preparation to the sequence counter flops |

`bash syn/run_synth.sh <unit>` gives the same report for one unit alone.
