-f rtl/abt_top_sim.f
dv/integ/integ_regs_pkg.sv
dv/integ/integ_tb.sv
