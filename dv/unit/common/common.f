rtl/abt_pkg.sv
rtl/common/abt_ram_sp.sv
rtl/common/abt_sync_fifo.sv
rtl/ram_models/fakeram7_2048x39.sv
rtl/ram_models/fakeram7_256x256.sv
rtl/ram_models/fakeram7_256x32.sv
dv/checkers/abt_sync_fifo_checker.sv
dv/unit/common/tb_common.sv
