rtl/abt_pkg.sv
rtl/common/abt_ram_sp.sv
rtl/common/abt_sync_fifo.sv
rtl/ram_models/fakeram7_2048x39.sv
rtl/ram_models/fakeram7_256x256.sv
rtl/ram_models/fakeram7_256x32.sv
rtl/abt_tbase_accum.sv
rtl/abt_tbase.sv
rtl/abt_seq_age.sv
rtl/abt_seq.sv
dv/checkers/abt_seq_checker.sv
dv/checkers/abt_tbase_checker.sv
dv/unit/seq/tb_seq.sv
