// Byte merge of an atomic result into its line.
module ak_amo_merge
  import ak_pkg::*;
(
    input  logic [   LineWidth-1:0] line,
    input  logic [AmoDataWidth-1:0] new_lane,
    input  logic [   LineBytes-1:0] byte_enable,
    output logic [   LineWidth-1:0] merged
);

  localparam int unsigned LaneBytes = AmoDataWidth / 8;

  always_comb begin
    for (int i = 0; i < LineBytes; i++) begin
      merged[8*i+:8] = byte_enable[i] ? new_lane[8*(i%LaneBytes)+:8] : line[8*i+:8];
    end
  end

endmodule
