[tasks]
order
steps

[options]
mode bmc
order: depth 28
steps: depth 28
multiclock off

[engines]
smtbmc bitwuzla

[script]
order: read_slang --top abt_hold_formal -G BackwardSteps=0 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv
steps: read_slang --top abt_hold_formal -G BackwardSteps=1 abt_pkg.sv abt_ram_sp.sv abt_sync_fifo.sv abt_hold_add.sv abt_hold_cmp.sv abt_hold_sorter.sv abt_hold_release.sv abt_hold_list.sv abt_hold_admit.sv abt_hold.sv abt_hold_formal.sv
prep -top abt_hold_formal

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
