// Assertions bound into ak_secded_enc.
module ak_secded_enc_chk #(
    parameter  int DATA_W  = 64,
    localparam int CheckW  = ak_secded_pkg::check_width(DATA_W),
    localparam int ParityW = CheckW - 1
) (
    input logic [DATA_W-1:0] data,
    input logic [CheckW-1:0] check
);

  logic [ParityW-1:0] positions[DATA_W];
  logic [ParityW-1:0] position_sum;

  for (genvar index = 0; index < DATA_W; index++) begin : g_position
    assign positions[index] = ParityW'(ak_secded_pkg::data_position(index));
  end

  // A codeword is valid when the positions of its set bits XOR to zero and
  // its overall parity is even.
  always_comb begin
    position_sum = '0;
    for (int index = 0; index < DATA_W; index++) begin
      if (data[index]) begin
        position_sum = position_sum ^ positions[index];
      end
    end
    for (int parity_index = 0; parity_index < ParityW; parity_index++) begin
      if (check[parity_index]) begin
        position_sum = position_sum ^ ParityW'(1 << parity_index);
      end
    end
  end

  // Combinational block, so deferred immediate assertions stand in for
  // clocked properties.
  always_comb begin
    if (!$isunknown(data)) begin
      a_codeword :
      assert final (position_sum == '0 && !(^{data, check}))
      else $error("ak_secded_enc: check bits do not form a codeword");
    end
  end

endmodule
