module fv_env
  import fly_pkg::*;
(
    input logic            clk,
    input logic            \gold_u_event.reg_pend_q ,
    input logic [SP_W-1:0] \gold_u_event.reg_sp_q ,
    input logic [SP_W-1:0] \gate_u_event.reg_sp_q
);

  // A pending register switch holds one set point in both copies. The lemma
  // is asserted at every cycle and assumed only for the cycles before, which
  // is sound because a first failure would still be seen.
  logic holds;
  logic held = 1'b1;

  assign holds = !\gold_u_event.reg_pend_q || (\gold_u_event.reg_sp_q == \gate_u_event.reg_sp_q );

  always_ff @(posedge clk) held <= holds;

  always_comb begin
    assume (held);
    assert (holds);
  end

endmodule
