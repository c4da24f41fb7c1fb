// SECDED checker and single-bit corrector.
module ak_secded_dec #(
    parameter  int DATA_W = 64,
    localparam int CheckW = ak_secded_pkg::check_width(DATA_W)
) (
    input  logic [DATA_W-1:0] data,
    input  logic [CheckW-1:0] check,
    output logic [DATA_W-1:0] data_out,
    output logic              single_error,
    output logic              double_error,
    output logic [CheckW-1:0] syndrome
);

  localparam int ParityW = CheckW - 1;
  localparam int CodeLength = DATA_W + ParityW;

  logic [ParityW-1:0] position;  // failing codeword position
  logic               overall_odd;
  logic               position_valid;
  logic [ DATA_W-1:0] flip;

  if (DATA_W < 1 || DATA_W > ak_secded_pkg::MaxDataW) begin : g_bad_width
    $error("ak_secded_dec: DATA_W must be 1 to %0d", ak_secded_pkg::MaxDataW);
  end

  // SYNDROME
  for (genvar parity_index = 0; parity_index < ParityW; parity_index++) begin : g_parity
    localparam logic [DATA_W-1:0] Mask = DATA_W'(ak_secded_pkg::parity_mask(DATA_W, parity_index));
    assign position[parity_index] = check[parity_index] ^ (^(data & Mask));
  end

  assign overall_odd = ^{data, check};
  assign syndrome = {overall_odd, position};

  // With an odd overall parity, a position past the codeword means at least
  // three bits flipped, so it is reported as uncorrectable.
  if (CodeLength == (1 << ParityW) - 1) begin : g_full_code
    assign position_valid = 1'b1;
  end else begin : g_short_code
    assign position_valid = position <= ParityW'(CodeLength);
  end

  // CORRECTION
  for (genvar index = 0; index < DATA_W; index++) begin : g_flip
    localparam int Position = ak_secded_pkg::data_position(index);
    assign flip[index] = overall_odd && (position == ParityW'(Position));
  end

  assign data_out = data ^ flip;
  assign single_error = overall_odd && position_valid;
  assign double_error = overall_odd ? !position_valid : (position != '0);

endmodule
