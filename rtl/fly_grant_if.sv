interface fly_grant_if;
  import fly_pkg::*;

  // one channel's answers to every port, same cycle as the request
  logic [NUM_PORTS-1:0][NUM_LANES-1:0] rd_grant;
  logic [NUM_PORTS-1:0]                wr_grant;

  modport queue(output rd_grant, output wr_grant);
  modport fe(input rd_grant, input wr_grant);
endinterface
