`verilator_config
// package constants serve every unit and the register header, so no one unit uses them all
lint_off -rule UNUSEDPARAM -file "*/fly_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/fly_trn_pkg.sv"
// the name clashes with a c library function in the generated c++ model only
lint_off -rule SYMRSVDWORD -file "*/fly_trn_*_if.sv" -match "*abort*"
// the stamp of the comparator head entry is read only by its bound checker
lint_off -rule UNUSEDSIGNAL -file "*/fly_trn_cmp.sv" -match "*'head'*"
