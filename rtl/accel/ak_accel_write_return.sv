// Write responses: burst answers gathered per entry, B sent in per-ID order.
module ak_accel_write_return
  import ak_pkg::*;
  import ak_accel_pkg::*;
#(
    parameter int unsigned WRITE_BURSTS = 256,
    parameter int unsigned OUT_DEPTH = 2,
    localparam int unsigned WriteWidth = $clog2(WRITE_BURSTS)
) (
    input logic clk,
    input logic rst_n,

    // ANSWER AT ALLOCATION AND AT EACH COMPLETION
    input logic                       record_write,
    input logic      [WriteWidth-1:0] record_entry,
    input axi_resp_e                  record_resp,
    input logic                       complete_valid,
    input logic      [WriteWidth-1:0] complete_entry,
    input axi_resp_e                  complete_resp,

    // BURSTS IN SEND ORDER
    input  logic                  send_valid,
    output logic                  send_ready,
    input  logic [WriteWidth-1:0] send_entry,
    input  logic [AccIdWidth-1:0] send_id,

    // WRITE RESPONSE CHANNEL
    output logic                  bvalid,
    input  logic                  bready,
    output logic [AccIdWidth-1:0] bid,
    output logic [ RespWidth-1:0] bresp
);

  typedef struct packed {
    logic [AccIdWidth-1:0] id;
    axi_resp_e             resp;
  } b_word_t;

  localparam int unsigned OutCountWidth = $clog2(OUT_DEPTH + 1);

  axi_resp_e [ WRITE_BURSTS-1:0] resp_q;
  b_word_t                       push_word;
  b_word_t                       head;
  logic      [OutCountWidth-1:0] unused_count;
  logic                          unused_full;
  logic                          unused_empty;

  // ANSWERS
  // The first error of a burst is its answer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_q <= '0;
    end else begin
      if (complete_valid && (complete_resp != RespOkay) && (resp_q[complete_entry] == RespOkay)) begin
        resp_q[complete_entry] <= complete_resp;
      end
      if (record_write) begin
        resp_q[record_entry] <= record_resp;
      end
    end
  end

  // OUTPUT QUEUE
  assign push_word.id   = send_id;
  assign push_word.resp = resp_q[send_entry];

  ak_fifo #(
      .WIDTH($bits(b_word_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(send_valid),
      .push_ready(send_ready),
      .push_data (push_word),
      .pop_valid (bvalid),
      .pop_ready (bready),
      .pop_data  (head),
      .count     (unused_count),
      .full      (unused_full),
      .empty     (unused_empty)
  );

  assign bid   = head.id;
  assign bresp = head.resp;

endmodule
