-f rtl/abt_top_sim.f
+incdir+dv/top
dv/top/abt_tb_if.sv
dv/top/abt_tb_pkg.sv
dv/top/abt_tb_one.sv
