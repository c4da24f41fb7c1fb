// Assertions bound into ak_rr_arb.
module ak_rr_arb_chk #(
    parameter  int NUM_REQ = 4,
    localparam int IndexW  = NUM_REQ > 1 ? $clog2(NUM_REQ) : 1,
    localparam int WaitW   = $clog2(NUM_REQ + 1) + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [NUM_REQ-1:0] req,
    input logic               advance,
    input logic [NUM_REQ-1:0] grant,
    input logic [ IndexW-1:0] grant_index
);

  // GRANT SHAPE
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req, advance}))
  else $error("ak_rr_arb: req or advance unknown");

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("ak_rr_arb: more than one grant");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("ak_rr_arb: grant without a request");

  a_grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) req != '0 |-> grant != '0)
  else $error("ak_rr_arb: requests but no grant");

  a_advance_with_grant :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> grant != '0)
  else $error("ak_rr_arb: advance without a grant");

  a_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant != '0 |-> grant == NUM_REQ'(1) << grant_index)
  else $error("ak_rr_arb: grant_index does not match grant");

  // FAIRNESS
  // A requester that holds its request loses at most NUM_REQ - 1 used grants.
  for (genvar requester = 0; requester < NUM_REQ; requester++) begin : g_wait
    logic [WaitW-1:0] lost_q;

    always_ff @(posedge clk) begin
      if (!rst_n || !req[requester] || (advance && grant[requester])) begin
        lost_q <= '0;
      end else if (advance) begin
        lost_q <= lost_q + 1'b1;
      end
    end

    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) lost_q < WaitW'(NUM_REQ))
    else $error("ak_rr_arb: requester %0d passed over too often", requester);
  end

endmodule
