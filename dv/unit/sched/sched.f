rtl/fly_pkg.sv
rtl/fly_cfg_if.sv
rtl/fly_qs_if.sv
rtl/fly_issue_if.sv
rtl/fly_ref_if.sv
rtl/fly_seq_if.sv
rtl/fly_sched_timing.sv
rtl/fly_sched_elig.sv
rtl/fly_sched_rules.sv
rtl/fly_sched_ctrl.sv
rtl/fly_sched_cand.sv
rtl/fly_sched_pick.sv
rtl/fly_sched.sv
rtl/fly_sched_chk.sv
dv/unit/sched/tb_sched.sv
