`verilator_config
// package constants serve every unit and the register header, so no one unit uses them all
lint_off -rule UNUSEDPARAM -file "*/fly_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/fly_trn_pkg.sv"
