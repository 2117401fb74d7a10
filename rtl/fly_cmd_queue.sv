module fly_cmd_queue
  import fly_pkg::*;
#(
  parameter int CH = 0
) (
  input  logic        clk,
  input  logic        rst_n,
  fly_cfg_if.unit     cfg,
  fly_chunk_if.queue  chunk [NUM_PORTS],
  fly_grant_if.queue  grant,
  fly_wbuf_if.queue   wbuf,
  fly_qs_if.queue     qs,
  fly_status_if.queue status
);
endmodule
