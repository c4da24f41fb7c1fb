// SECDED check bit generator.
module ak_secded_enc #(
    parameter  int DATA_W = 64,
    localparam int CheckW = ak_secded_pkg::check_width(DATA_W)
) (
    input  logic [DATA_W-1:0] data,
    output logic [CheckW-1:0] check
);

  localparam int ParityW = CheckW - 1;

  logic [ParityW-1:0] parity;

  if (DATA_W < 1 || DATA_W > ak_secded_pkg::MaxDataW) begin : g_bad_width
    $error("ak_secded_enc: DATA_W must be 1 to %0d", ak_secded_pkg::MaxDataW);
  end

  // HAMMING PARITY
  for (genvar parity_index = 0; parity_index < ParityW; parity_index++) begin : g_parity
    localparam logic [DATA_W-1:0] Mask = DATA_W'(ak_secded_pkg::parity_mask(DATA_W, parity_index));
    assign parity[parity_index] = ^(data & Mask);
  end

  // Overall parity on top
  assign check = {^{data, parity}, parity};

endmodule
