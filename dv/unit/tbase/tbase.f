rtl/abt_pkg.sv
rtl/abt_tbase_accum.sv
rtl/abt_tbase.sv
dv/checkers/abt_tbase_checker.sv
dv/unit/tbase/tb_tbase.sv
