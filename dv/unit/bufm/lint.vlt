`verilator_config
// The shared package holds constants of other units too
lint_off -rule UNUSEDPARAM -file "*rtl/abt_pkg.sv"
