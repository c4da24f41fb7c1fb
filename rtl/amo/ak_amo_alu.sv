// Atomic arithmetic, logic, min/max and compare for one operation.
module ak_amo_alu
  import ak_pkg::*;
#(
    localparam int unsigned AluWidth = AmoDataWidth / 2,
    localparam int unsigned WordIndexWidth = LineOffsetWidth - 2
) (
    input amo_op_e op,
    input amo_size_e size,
    input logic [WordIndexWidth-1:0] word_index,
    input logic poison,
    input logic [AluWidth-1:0] alu_a,
    input logic [AluWidth-1:0] alu_b,
    input logic [AmoDataWidth-1:0] old_value,
    input logic [AmoDataWidth-1:0] swap_value,
    input logic [AmoDataWidth-1:0] compare_value,
    output logic [AmoDataWidth-1:0] new_lane,  // new value repeated across a 16-byte lane
    output logic [LineBytes-1:0] byte_enable,
    output logic wrote
);


  logic [ AluWidth-1:0] sum;
  logic                 less_signed;
  logic                 less_unsigned;
  logic                 compare_match;
  logic [ AluWidth-1:0] result;
  logic [LineBytes-1:0] size_mask;

  // ARITHMETIC
  assign sum           = alu_a + alu_b;
  assign less_signed   = $signed(alu_a) < $signed(alu_b);
  assign less_unsigned = alu_a < alu_b;
  assign compare_match = old_value == compare_value;

  always_comb begin
    unique case (op)
      AmoAdd:  result = sum;
      AmoSwap: result = alu_b;
      AmoAnd:  result = alu_a & alu_b;
      AmoOr:   result = alu_a | alu_b;
      AmoXor:  result = alu_a ^ alu_b;
      AmoSmin: result = less_signed ? alu_a : alu_b;
      AmoSmax: result = less_signed ? alu_b : alu_a;
      AmoUmin: result = less_unsigned ? alu_a : alu_b;
      AmoUmax: result = less_unsigned ? alu_b : alu_a;
      default: result = alu_b;
    endcase
  end

  // LANE REPLICATION
  always_comb begin
    if (op == AmoCas) begin
      unique case (size)
        AmoSize32: new_lane = {(AmoDataWidth / 32) {swap_value[31:0]}};
        AmoSize64: new_lane = {(AmoDataWidth / AluWidth) {swap_value[AluWidth-1:0]}};
        default:   new_lane = swap_value;
      endcase
    end else begin
      unique case (size)
        AmoSize32: new_lane = {(AmoDataWidth / 32) {result[31:0]}};
        default:   new_lane = {(AmoDataWidth / AluWidth) {result}};
      endcase
    end
  end

  // BYTE ENABLES
  assign wrote = !poison && ((op != AmoCas) || compare_match);

  always_comb begin
    for (int i = 0; i < LineBytes; i++) begin
      logic [WordIndexWidth-1:0] position;
      position = WordIndexWidth'(i >> 2);
      unique case (size)
        AmoSize32: size_mask[i] = position == word_index;
        AmoSize64: size_mask[i] = position[3:1] == word_index[3:1];
        default:   size_mask[i] = position[3:2] == word_index[3:2];
      endcase
    end
  end

  assign byte_enable = wrote ? size_mask : '0;

endmodule
