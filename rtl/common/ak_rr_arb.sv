// Round-robin arbiter with a registered priority pointer.
module ak_rr_arb #(
    parameter  int NUM_REQ = 4,
    localparam int IndexW  = NUM_REQ > 1 ? $clog2(NUM_REQ) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [NUM_REQ-1:0] req,
    input  logic               advance,
    output logic [NUM_REQ-1:0] grant,
    output logic [ IndexW-1:0] grant_index
);

  logic [NUM_REQ-1:0] after_last_q;  // requesters behind the last grant
  logic [NUM_REQ-1:0] masked_req;
  logic [NUM_REQ-1:0] masked_first;
  logic [NUM_REQ-1:0] plain_first;

  if (NUM_REQ < 1) begin : g_bad_count
    $error("ak_rr_arb: NUM_REQ must be at least 1");
  end

  // Bit i is set when any bit below i is set. The doubling steps form a
  // prefix OR of log2(NUM_REQ) levels.
  function automatic logic [NUM_REQ-1:0] any_below(logic [NUM_REQ-1:0] value);
    logic [NUM_REQ-1:0] result;
    result = value << 1;
    for (int shift = 1; shift < NUM_REQ; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // GRANT
  assign masked_req   = req & after_last_q;
  assign masked_first = masked_req & ~any_below(masked_req);
  assign plain_first  = req & ~any_below(req);
  assign grant        = (masked_req != '0) ? masked_first : plain_first;

  // INDEX ENCODER
  for (genvar index_bit = 0; index_bit < IndexW; index_bit++) begin : g_index
    logic [NUM_REQ-1:0] select;

    for (genvar requester = 0; requester < NUM_REQ; requester++) begin : g_select
      assign select[requester] = ((requester >> index_bit) & 1) != 0;
    end

    assign grant_index[index_bit] = (grant & select) != '0;
  end

  // PRIORITY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_last_q <= '1;
    end else if (advance) begin
      after_last_q <= any_below(grant);
    end
  end

endmodule
