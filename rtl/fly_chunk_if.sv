interface fly_chunk_if;
  import fly_pkg::*;

  // read chunk registers, one per lane (0 best effort, 1 high priority)
  logic [NUM_LANES-1:0]             rd_valid;
  rd_chunk_t [NUM_LANES-1:0]        rd_chunk;

  // the port's current high-priority burst may mark the banks it enters
  logic                             rd_hold;

  // write beats in aw order
  logic                             wr_valid;
  wr_beat_t                         wr_beat;

  modport fe(output rd_valid, output rd_chunk, output rd_hold, output wr_valid, output wr_beat);
  modport queue(input rd_valid, input rd_chunk, input rd_hold, input wr_valid, input wr_beat);
endinterface
