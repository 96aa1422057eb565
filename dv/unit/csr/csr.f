--timescale 1ns/1ps
rtl/abt_pkg.sv
rtl/abt_csr_counter.sv
rtl/abt_csr_counters.sv
rtl/abt_csr_irq.sv
rtl/abt_csr_time.sv
rtl/abt_csr_config.sv
rtl/abt_csr_qbv.sv
rtl/abt_csr_table.sv
rtl/abt_csr.sv
dv/checkers/abt_csr_checker.sv
+incdir+dv/unit/csr
dv/unit/csr/csr_model_pkg.sv
dv/unit/csr/tb_csr.sv
