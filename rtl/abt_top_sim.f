-f rtl/abt_top_lint.f
dv/checkers/abt_bufm_checker.sv
dv/checkers/abt_csr_checker.sv
dv/checkers/abt_egate_checker.sv
dv/checkers/abt_hold_checker.sv
dv/checkers/abt_parse_checker.sv
dv/checkers/abt_seq_checker.sv
dv/checkers/abt_stamp_checker.sv
dv/checkers/abt_sync_fifo_checker.sv
dv/checkers/abt_tbase_checker.sv
