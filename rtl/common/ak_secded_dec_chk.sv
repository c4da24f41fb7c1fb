// Assertions bound into ak_secded_dec.
module ak_secded_dec_chk #(
    parameter  int DATA_W  = 64,
    localparam int CheckW  = ak_secded_pkg::check_width(DATA_W),
    localparam int ParityW = CheckW - 1
) (
    input logic [DATA_W-1:0] data,
    input logic [CheckW-1:0] check,
    input logic [DATA_W-1:0] data_out,
    input logic              single_error,
    input logic              double_error,
    input logic [CheckW-1:0] syndrome
);

  logic [ParityW-1:0] positions      [DATA_W];
  logic [ DATA_W-1:0] corrected;
  logic               position_match;

  for (genvar index = 0; index < DATA_W; index++) begin : g_position
    assign positions[index] = ParityW'(ak_secded_pkg::data_position(index));
  end

  assign corrected = data ^ data_out;

  // The one corrected bit must sit at the position the syndrome names
  always_comb begin
    position_match = 1'b0;
    for (int index = 0; index < DATA_W; index++) begin
      if (corrected[index] && positions[index] == syndrome[ParityW-1:0]) begin
        position_match = 1'b1;
      end
    end
  end

  // Combinational block, so deferred immediate assertions stand in for
  // clocked properties.
  always_comb begin
    if (!$isunknown({data, check})) begin
      a_one_class :
      assert final (!(single_error && double_error))
      else $error("ak_secded_dec: single and double error together");

      a_clean_passes :
      assert final (single_error || double_error || (syndrome == '0 && data_out == data))
      else $error("ak_secded_dec: clean word changed or syndrome set");

      a_zero_syndrome :
      assert final (syndrome != '0 || !(single_error || double_error))
      else $error("ak_secded_dec: error flagged with a zero syndrome");

      a_double_untouched :
      assert final (!double_error || data_out == data)
      else $error("ak_secded_dec: data changed on an uncorrectable word");

      a_single_one_bit :
      assert final (!single_error || $countones(corrected) <= 1)
      else $error("ak_secded_dec: more than one bit corrected");

      a_single_position :
      assert final (!single_error || corrected == '0 || position_match)
      else $error("ak_secded_dec: corrected bit does not match the syndrome");
    end
  end

endmodule
