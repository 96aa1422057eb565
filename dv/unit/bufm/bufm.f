rtl/abt_pkg.sv
rtl/abt_bufm_pkg.sv
rtl/common/abt_ram_sp.sv
rtl/common/abt_sync_fifo.sv
rtl/ram_models/fakeram7_2048x39.sv
rtl/ram_models/fakeram7_256x256.sv
rtl/ram_models/fakeram7_256x32.sv
rtl/abt_bufm_data.sv
rtl/abt_bufm_freelist.sv
rtl/abt_bufm_write.sv
rtl/abt_bufm_admit.sv
rtl/abt_bufm_commit.sv
rtl/abt_bufm_free_arb.sv
rtl/abt_bufm_read.sv
rtl/abt_bufm_read_beat.sv
rtl/abt_bufm.sv
dv/checkers/abt_bufm_checker.sv
dv/unit/bufm/tb_bufm.sv
