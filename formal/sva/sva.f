formal/sva/fly_sched_own_sva.sv
formal/sva/fly_sched_timing_sva.sv
formal/sva/fly_open_rows.sv
formal/sva/fly_sched_hp_sva.sv
formal/sva/fly_datapath_order_sva.sv
formal/sva/fly_seq_progress_sva.sv
formal/sva/fly_sva_bind.sv
