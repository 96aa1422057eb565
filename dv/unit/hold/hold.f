rtl/abt_pkg.sv
rtl/common/abt_ram_sp.sv
rtl/common/abt_sync_fifo.sv
rtl/ram_models/fakeram7_2048x39.sv
rtl/ram_models/fakeram7_256x256.sv
rtl/ram_models/fakeram7_256x32.sv
rtl/abt_hold_add.sv
rtl/abt_hold_cmp.sv
rtl/abt_hold_sorter.sv
rtl/abt_hold_release.sv
rtl/abt_hold_list.sv
rtl/abt_hold_admit.sv
rtl/abt_hold.sv
dv/checkers/abt_hold_checker.sv
dv/unit/hold/tb_hold.sv
