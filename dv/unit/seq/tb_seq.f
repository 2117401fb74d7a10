+incdir+dv/unit/seq
rtl/fly_pkg.sv
rtl/fly_cfg_if.sv
rtl/fly_mrr_if.sv
rtl/fly_seq_if.sv
rtl/fly_seq_regs_if.sv
rtl/fly_status_if.sv
rtl/fly_ram_sp.sv
rtl/fly_seq_event.sv
rtl/fly_seq_core.sv
rtl/fly_seq_bus.sv
rtl/fly_seq_phy.sv
rtl/fly_seq.sv
rtl/fly_regs_tim.sv
rtl/fly_regs.sv
rtl/fly_seq_chk.sv
rtl/fly_regs_chk.sv
dv/unit/seq/tb_seq.sv
