module fv_env
  import fly_pkg::*;
(
    input logic clk,
    input logic \gold_u_arb.valid_q ,
    input logic \gold_u_arb.forced_q ,
    input logic \gate_u_arb.forced_q ,
    input logic \gold_u_sched.u_elig.ref_want_q ,
    input logic \gold_u_sched.u_elig.ref_forced_q ,
    input logic \gate_u_sched.u_elig.ref_forced_q
);

  // A valid request, and the scheduler's registered copy of it, carry one
  // forced flag in both copies. The lemma is asserted at every cycle and
  // assumed only for the cycles before, which is sound because a first
  // failure would still be seen.
  logic holds;
  logic held = 1'b1;

  assign holds = (!\gold_u_arb.valid_q || (\gold_u_arb.forced_q == \gate_u_arb.forced_q ))
              && (!\gold_u_sched.u_elig.ref_want_q ||
                  (\gold_u_sched.u_elig.ref_forced_q == \gate_u_sched.u_elig.ref_forced_q ));

  always_ff @(posedge clk) held <= holds;

  always_comb begin
    assume (held);
    assert (holds);
  end

endmodule
