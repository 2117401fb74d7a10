rtl/fly_pkg.sv
rtl/fly_cfg_if.sv
rtl/fly_chunk_if.sv
rtl/fly_grant_if.sv
rtl/fly_wbuf_if.sv
rtl/fly_qs_if.sv
rtl/fly_status_if.sv
rtl/fly_cmd_queue_rr.sv
rtl/fly_cmd_queue_rd.sv
rtl/fly_cmd_queue_wr.sv
rtl/fly_cmd_queue.sv
rtl/fly_cmd_queue_chk.sv
dv/unit/cmd_queue/tb_cmd_queue.sv
