// Assertions bound into ak_credit_tx.
module ak_credit_tx_chk #(
    parameter int MAX_CREDITS = 8,
    localparam int CountW = $clog2(MAX_CREDITS + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              credit_in,
    input logic              consume,
    input logic              credit_avail,
    input logic [CountW-1:0] credit_count
);

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({credit_in, consume}))
  else $error("ak_credit_tx: credit_in or consume unknown");

  // A credit arriving in the same cycle cannot be spent yet
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) consume |-> credit_avail)
  else $error("ak_credit_tx: credit consumed with none held");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_in && !consume |-> credit_count < CountW'(MAX_CREDITS))
  else $error("ak_credit_tx: more than MAX_CREDITS granted");

  a_avail_flag :
  assert property (@(posedge clk) disable iff (!rst_n) credit_avail == (credit_count != '0))
  else $error("ak_credit_tx: credit_avail does not match the count");

endmodule
