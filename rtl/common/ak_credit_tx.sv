// Credit counter on the sending side of a credited channel.
module ak_credit_tx #(
    parameter int MAX_CREDITS = 8,
    localparam int CountW = $clog2(MAX_CREDITS + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              credit_in,
    input  logic              consume,
    output logic              credit_avail,
    output logic [CountW-1:0] credit_count
);

  logic [CountW-1:0] count_q;

  if (MAX_CREDITS < 1) begin : g_bad_credits
    $error("ak_credit_tx: MAX_CREDITS must be at least 1");
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountW'(credit_in) - CountW'(consume);
    end
  end

  assign credit_avail = count_q != '0;
  assign credit_count = count_q;

endmodule
