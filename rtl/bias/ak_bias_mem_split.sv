// Table port of the bias unit split over the two memory channels by the line interleave.
module ak_bias_mem_split
  import ak_pkg::*, ak_bias_pkg::*;
#(
    parameter int unsigned TABLE_WRITES = 32  // table writes one channel keeps outstanding
) (
    input logic clk,
    input logic rst_n,

    ak_bias_mem_if.memory unit,
    ak_bias_mem_if.bias   channel0,
    ak_bias_mem_if.bias   channel1
);

  localparam int unsigned DoneCountWidth = $clog2(NumMemChannels * TABLE_WRITES + 1);

  typedef struct packed {
    logic [BiasFillWidth-1:0] fill;
    logic [PagesPerLine-1:0]  bits;
    logic                     poison;
    logic                     error;
  } table_answer_t;

  // REQUEST ROUTING
  logic rd_channel;
  logic wr_channel;

  assign rd_channel         = channel_of(unit.rd_line);
  assign wr_channel         = channel_of(unit.wr_line);

  assign channel0.rd_valid  = unit.rd_valid && !rd_channel;
  assign channel1.rd_valid  = unit.rd_valid && rd_channel;
  assign channel0.rd_line   = unit.rd_line;
  assign channel1.rd_line   = unit.rd_line;
  assign channel0.rd_id     = unit.rd_id;
  assign channel1.rd_id     = unit.rd_id;
  assign unit.rd_ready      = rd_channel ? channel1.rd_ready : channel0.rd_ready;

  assign channel0.wr_valid  = unit.wr_valid && !wr_channel;
  assign channel1.wr_valid  = unit.wr_valid && wr_channel;
  assign channel0.wr_line   = unit.wr_line;
  assign channel1.wr_line   = unit.wr_line;
  assign channel0.wr_strobe = unit.wr_strobe;
  assign channel1.wr_strobe = unit.wr_strobe;
  assign channel0.wr_byte   = unit.wr_byte;
  assign channel1.wr_byte   = unit.wr_byte;
  assign unit.wr_ready      = wr_channel ? channel1.wr_ready : channel0.wr_ready;

  // READ DATA MERGE
  // Both channels can answer in one cycle and neither can be refused. Each
  // queue holds as many answers as there are fill buffers, so it never fills.
  // Only bit 0 of every table byte is kept, which is all the unit reads.
  table_answer_t answer0;
  table_answer_t answer1;
  table_answer_t head0;
  table_answer_t head1;
  table_answer_t head;
  logic          head0_valid;
  logic          head1_valid;
  logic          take0;
  logic          take1;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  logic          answer0_room;
  logic          answer1_room;
  /* verilator lint_on UNUSEDSIGNAL */

  assign answer0 = '{
          fill: channel0.rsp_id,
          bits: line_bias_bits(channel0.rsp_data),
          poison: channel0.rsp_poison,
          error: channel0.rsp_error
      };
  assign answer1 = '{
          fill: channel1.rsp_id,
          bits: line_bias_bits(channel1.rsp_data),
          poison: channel1.rsp_poison,
          error: channel1.rsp_error
      };

  /* verilator lint_off PINCONNECTEMPTY */
  ak_fifo #(
      .WIDTH($bits(table_answer_t)),
      .DEPTH(BiasFillBuffers)
  ) u_answer0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(channel0.rsp_valid),
      .push_ready(answer0_room),
      .push_data (answer0),
      .pop_valid (head0_valid),
      .pop_ready (take0),
      .pop_data  (head0),
      .count     (),
      .full      (),
      .empty     ()
  );

  ak_fifo #(
      .WIDTH($bits(table_answer_t)),
      .DEPTH(BiasFillBuffers)
  ) u_answer1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(channel1.rsp_valid),
      .push_ready(answer1_room),
      .push_data (answer1),
      .pop_valid (head1_valid),
      .pop_ready (take1),
      .pop_data  (head1),
      .count     (),
      .full      (),
      .empty     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign take0 = head0_valid;
  assign take1 = head1_valid && !head0_valid;
  assign head  = head0_valid ? head0 : head1;

  always_comb begin
    unit.rsp_data = '0;
    for (int page = 0; page < PagesPerLine; page++) begin
      unit.rsp_data[page*TableByteWidth] = head.bits[page];
    end
  end

  assign unit.rsp_valid  = head0_valid || head1_valid;
  assign unit.rsp_id     = head.fill;
  assign unit.rsp_poison = head.poison;
  assign unit.rsp_error  = head.error;

  // WRITE RESPONSE MERGE
  // The unit only counts write responses and their errors, so both channels
  // feed two counters that are drained at one response a cycle.
  logic [DoneCountWidth-1:0] done_count_q;
  logic [DoneCountWidth-1:0] error_count_q;
  logic                      done_out;
  logic                      error_out;

  assign done_out  = done_count_q != '0;
  assign error_out = error_count_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_count_q  <= '0;
      error_count_q <= '0;
    end else begin
      done_count_q <= done_count_q + DoneCountWidth'(channel0.wr_done_valid) +
          DoneCountWidth'(channel1.wr_done_valid) - DoneCountWidth'(done_out);
      error_count_q <= error_count_q +
          DoneCountWidth'(channel0.wr_done_valid && channel0.wr_done_error) +
          DoneCountWidth'(channel1.wr_done_valid && channel1.wr_done_error) -
          DoneCountWidth'(error_out);
    end
  end

  assign unit.wr_done_valid = done_out;
  assign unit.wr_done_error = error_out;

endmodule
