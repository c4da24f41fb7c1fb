// Assertions bound into ak_credit_rx.
module ak_credit_rx_chk #(
    parameter  int CREDITS = 8,
    localparam int CountW  = $clog2(CREDITS + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              enable,
    input logic              credit_release,
    input logic              credit_out,
    input logic [CountW-1:0] owed
);

  // QUIET STATES
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !credit_out)
  else $error("ak_credit_rx: credit returned during reset");

  a_quiet_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !credit_out)
  else $error("ak_credit_rx: credit returned while disabled");

  // ACCOUNTING
  a_release_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({enable, credit_release}))
  else $error("ak_credit_rx: enable or credit_release unknown");

  a_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_release && !credit_out |-> owed < CountW'(CREDITS))
  else $error("ak_credit_rx: more releases than credits handed out");

  a_owed_range :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= CountW'(CREDITS))
  else $error("ak_credit_rx: owed count above CREDITS");

  a_owed_returned :
  assert property (@(posedge clk) disable iff (!rst_n) enable && owed != '0 |-> credit_out)
  else $error("ak_credit_rx: an owed credit was held back while enabled");

  c_initial_burst :
  cover property (@(posedge clk) disable iff (!rst_n) credit_out [* CREDITS]);

endmodule
