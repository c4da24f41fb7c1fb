// Old value and operand extraction for the atomic read stage.
module ak_amo_extract
  import ak_pkg::*;
#(
    localparam int unsigned AluWidth = AmoDataWidth / 2,
    localparam int unsigned WordIndexWidth = LineOffsetWidth - 2
) (
    input  logic      [     LineWidth-1:0] line,
    input  logic      [  OperandWidth-1:0] operand,
    input  logic      [WordIndexWidth-1:0] word_index,    // offset in 32-bit words
    input  amo_size_e                      size,
    input  amo_op_e                        op,
    output logic      [  AmoDataWidth-1:0] old_value,
    output logic      [      AluWidth-1:0] alu_a,
    output logic      [      AluWidth-1:0] alu_b,
    output logic      [  AmoDataWidth-1:0] swap_value,
    output logic      [  AmoDataWidth-1:0] compare_value
);

  localparam int unsigned LanesPerLine = LineWidth / AmoDataWidth;

  logic [LanesPerLine-1:0][AmoDataWidth-1:0] lanes;
  logic [AmoDataWidth-1:0] lane;
  logic [AluWidth-1:0] half;
  logic [AluWidth/2-1:0] word;
  logic [AmoDataWidth-1:0] operand_low;
  logic [AmoDataWidth-1:0] operand_high;
  logic [AluWidth-1:0] operand_half;
  logic signed_op;

  // OLD VALUE
  assign lanes = line;
  assign lane  = lanes[word_index[3:2]];
  assign half  = word_index[1] ? lane[AmoDataWidth-1:AluWidth] : lane[AluWidth-1:0];
  assign word  = word_index[0] ? half[AluWidth-1:AluWidth/2] : half[AluWidth/2-1:0];

  always_comb begin
    unique case (size)
      AmoSize32: old_value = AmoDataWidth'(word);
      AmoSize64: old_value = AmoDataWidth'(half);
      default:   old_value = lane;
    endcase
  end

  // OPERANDS
  assign operand_low  = operand[AmoDataWidth-1:0];
  assign operand_high = operand[OperandWidth-1:AmoDataWidth];
  assign operand_half = operand_low[AluWidth-1:0];

  always_comb begin
    unique case (size)
      AmoSize32: begin
        swap_value    = AmoDataWidth'(operand_low[AluWidth/2-1:0]);
        compare_value = AmoDataWidth'(operand_high[AluWidth/2-1:0]);
      end
      AmoSize64: begin
        swap_value    = AmoDataWidth'(operand_half);
        compare_value = AmoDataWidth'(operand_high[AluWidth-1:0]);
      end
      default: begin
        swap_value    = operand_low;
        compare_value = operand_high;
      end
    endcase
  end

  // ALU INPUTS
  // A 32-bit op is widened to 64 bits here, with sign extension for the
  // signed min and max, so the ALU only ever compares 64-bit values.
  assign signed_op = (op == AmoSmin) || (op == AmoSmax);

  always_comb begin
    if (size == AmoSize32) begin
      alu_a = signed_op ? AluWidth'($signed(word)) : AluWidth'(word);
      alu_b = signed_op ? AluWidth'($signed(operand_half[AluWidth/2-1:0])) :
          AluWidth'(operand_half[AluWidth/2-1:0]);
    end else begin
      alu_a = half;
      alu_b = operand_half;
    end
  end

endmodule
