rtl/fly_pkg.sv
rtl/fly_sched_timing.sv
dv/unit/refresh/tb_derate.sv
