rtl/fly_pkg.sv
dv/unit/header/tb_header.sv
dv/unit/header/header_dpi.c
