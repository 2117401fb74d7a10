// the netlist lacks the rtl modules that the proved properties bind into, so this
// stands in for their bind module and checks the netlist's control outputs instead
module fly_sva_bind;

  bind fly_top fly_gls_known u_known (.*);

endmodule
