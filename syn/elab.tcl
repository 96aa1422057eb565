# Elaboration check of the whole design: no latch, loop, undriven or multiply driven net
yosys read_slang -f rtl/abt_top_lint.f --top abt_top
yosys hierarchy -check -top abt_top
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat
