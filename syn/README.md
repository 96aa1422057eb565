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

These figures were measured at the slow corner, the full design with `make synth` and each unit with `bash syn/run_synth.sh <unit>`. Slack is in picoseconds. A `make synth` run took 17 minutes on a machine shared with simulations.

| Design | Cells | Macros | Worst slack | TNS |
|---|---|---|---|---|
| `abt_top` | 365,074 | 62 | +964.9 | 0 |
| `abt_tbase` | 15,000 | 0 | +1554.3 | 0 |
| `abt_stamp` | 36,180 | 1 | +1594.1 | 0 |
| `abt_parse` (Ethernet side) | 121,675 | 0 | +1609.6 | 0 |
| `abt_bufm` | 40,078 | 21 | +1054.2 | 0 |
| `abt_seq` | 24,003 | 4 | +1553.4 | 0 |
| `abt_hold` | 26,655 | 5 | +1381.8 | 0 |
| `abt_egate` | 58,878 | 10 | +937.5 | 0 |
| `abt_csr` | 17,464 | 0 | +1259.7 | 0 |

A unit run puts the full 556 ps input delay on every input, so its worst paths often start at a port. In the full design the neighbouring unit drives those inputs instead, which is why the top can show more slack than `abt_egate` alone.
