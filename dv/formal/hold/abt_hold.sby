[tasks]
order
steps
cover
release
first
second
order_deep
steps_deep
turn
sweep
replay

[options]
order: mode bmc
order: depth 33
steps: mode bmc
steps: depth 33
cover: mode cover
cover: depth 33
cover: vcd off
release: mode bmc
release: depth 37
release: expect fail
release: vcd off
first: mode bmc
first: depth 33
first: expect fail
first: vcd off
second: mode bmc
second: depth 33
second: expect fail
second: vcd off
order_deep: mode bmc
order_deep: depth 37
steps_deep: mode bmc
steps_deep: depth 37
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
cover: smtbmc bitwuzla
order: abc bmc3
steps: abc bmc3
order_deep: abc bmc3
steps_deep: abc bmc3
release: abc bmc3
first: abc bmc3
second: abc bmc3
turn: abc bmc3
sweep: abc bmc3
replay: abc bmc3

[script]
order: read_slang --top abt_hold_formal -G BackwardSteps=0 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv abt_hold_formal_checker.sv
order_deep: read_slang --top abt_hold_formal -G BackwardSteps=0 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv abt_hold_formal_checker.sv
steps: read_slang --top abt_hold_formal -G BackwardSteps=1 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv abt_hold_formal_checker.sv
steps_deep: read_slang --top abt_hold_formal -G BackwardSteps=1 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv abt_hold_formal_checker.sv
cover: read_slang --top abt_hold_formal -G BackwardSteps=1 -G Witness=9 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv
release: read_slang --top abt_hold_formal -G BackwardSteps=1 -G Witness=1 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv
first: read_slang --top abt_hold_formal -G BackwardSteps=1 -G Witness=5 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv
second: read_slang --top abt_hold_formal -G BackwardSteps=1 -G Witness=6 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv
turn: read_slang --top abt_hold_formal -G BackwardSteps=1 -G Witness=2 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv
sweep: read_slang --top abt_hold_formal -G BackwardSteps=1 -G Witness=3 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv
replay: read_slang --top abt_hold_formal -G BackwardSteps=1 -G Witness=4 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv
prep -top abt_hold_formal
order: memory_map
order_deep: memory_map
steps: memory_map
steps_deep: memory_map
release: memory_map
first: memory_map
second: memory_map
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
