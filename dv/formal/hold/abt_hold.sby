[tasks]
order
steps
cover
release
turn
sweep
replay

[options]
order: mode bmc
order: depth 28
steps: mode bmc
steps: depth 28
cover: mode cover
cover: depth 28
cover: vcd off
release: mode bmc
release: depth 29
release: expect fail
release: vcd off
turn: mode bmc
turn: depth 48
turn: expect fail
turn: vcd off
sweep: mode bmc
sweep: depth 48
sweep: expect fail
sweep: vcd off
replay: mode bmc
replay: depth 52
replay: expect fail
replay: vcd off
multiclock off

[engines]
order: smtbmc bitwuzla
steps: smtbmc bitwuzla
cover: smtbmc bitwuzla
release: abc bmc3
turn: abc bmc3
sweep: abc bmc3
replay: abc bmc3

[script]
order: read_slang --top abt_hold_formal -G BackwardSteps=0 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv abt_hold_formal_checker.sv
steps: read_slang --top abt_hold_formal -G BackwardSteps=1 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv abt_hold_formal_checker.sv
cover: read_slang --top abt_hold_formal -G BackwardSteps=1 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv
release: read_slang --top abt_hold_formal -G BackwardSteps=1 -G Witness=1 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv
turn: read_slang --top abt_hold_formal -G BackwardSteps=1 -G Witness=2 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv
sweep: read_slang --top abt_hold_formal -G BackwardSteps=1 -G Witness=3 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv
replay: read_slang --top abt_hold_formal -G BackwardSteps=1 -G Witness=4 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv
prep -top abt_hold_formal
release: memory_map
turn: memory_map
sweep: memory_map
replay: memory_map

[files]
../../../rtl/abt_pkg.sv
../../../rtl/common/abt_ram_sp.sv
../../../rtl/common/abt_sync_fifo.sv
../../../rtl/abt_hold_add.sv
../../../rtl/abt_hold_cmp.sv
../../../rtl/abt_hold_sorter.sv
../../../rtl/abt_hold_release.sv
../../../rtl/abt_hold_list.sv
../../../rtl/abt_hold_admit.sv
../../../rtl/abt_hold.sv
abt_hold_formal.sv
abt_hold_formal_checker.sv
