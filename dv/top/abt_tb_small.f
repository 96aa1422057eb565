// abt_tb_one at the sizes of the layout build (LAYOUT_PARAMS in the Makefile)
-f rtl/abt_top_sim.f
+incdir+dv/top
-GNumCells=512
-GNumSlots=2048
-GNumStreams=16
dv/top/abt_tb_if.sv
dv/top/abt_tb_pkg.sv
dv/top/abt_tb_one.sv
