// Credit return on the receiving side of a credited channel.
module ak_credit_rx #(
    parameter  int CREDITS = 8,
    localparam int CountW  = $clog2(CREDITS + 1)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic enable,
    input  logic credit_release,
    output logic credit_out
);

  logic [CountW-1:0] owed_q;  // credits not yet returned

  if (CREDITS < 1) begin : g_bad_credits
    $error("ak_credit_rx: CREDITS must be at least 1");
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= CountW'(CREDITS);
    end else begin
      owed_q <= owed_q + CountW'(credit_release) - CountW'(credit_out);
    end
  end

  // Gate with rst_n as well, because owed_q is only reloaded at the first
  // clock edge of a reset and no credit may leave before that.
  assign credit_out = rst_n && enable && (owed_q != '0);

endmodule
