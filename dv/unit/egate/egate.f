--timescale 1ns/1ps
rtl/abt_pkg.sv
rtl/common/abt_ram_sp.sv
rtl/common/abt_sync_fifo.sv
rtl/ram_models/fakeram7_2048x39.sv
rtl/ram_models/fakeram7_256x256.sv
rtl/ram_models/fakeram7_256x32.sv
rtl/abt_egate_pkg.sv
rtl/abt_egate_list.sv
rtl/abt_egate_lookup.sv
rtl/abt_egate_remainder.sv
rtl/abt_egate_runs.sv
rtl/abt_egate_switch.sv
rtl/abt_egate_engine.sv
rtl/abt_egate_gcl.sv
rtl/abt_egate_queue.sv
rtl/abt_egate_select.sv
rtl/abt_egate_tx.sv
rtl/abt_egate.sv
dv/checkers/abt_egate_checker.sv
dv/unit/egate/tb_egate.sv
