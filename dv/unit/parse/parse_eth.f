rtl/abt_pkg.sv
rtl/common/abt_ram_sp.sv
rtl/common/abt_sync_fifo.sv
rtl/ram_models/fakeram7_2048x39.sv
rtl/ram_models/fakeram7_256x256.sv
rtl/ram_models/fakeram7_256x32.sv
rtl/abt_parse_cam.sv
rtl/abt_parse_attr.sv
rtl/abt_parse_trailer.sv
rtl/abt_parse.sv
dv/checkers/abt_parse_checker.sv
dv/unit/parse/tb_parse.sv
-GRadio=0
