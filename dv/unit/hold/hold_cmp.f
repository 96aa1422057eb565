rtl/abt_hold_cmp.sv
dv/unit/hold/tb_hold_cmp.sv
