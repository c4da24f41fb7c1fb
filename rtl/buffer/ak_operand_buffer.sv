// Atomic operand slots of the tracker entries, one read and one write port.
module ak_operand_buffer
  import ak_pkg::*;
#(
    parameter int unsigned TRACKERS = MaxTrackers
) (
    input logic clk,
    input logic rst_n,

    ak_opbuf_wr_if.buffer wr_lane0,
    ak_opbuf_wr_if.buffer wr_lane1,
    ak_opbuf_rd_if.buffer rd
);

  localparam int unsigned Writers = 2;
  localparam int unsigned IndexWidth = $clog2(TRACKERS);

  if (TRACKERS > MaxTrackers) begin : g_bad_size
    $error("ak_operand_buffer: TRACKERS must be at most MaxTrackers");
  end

  // WRITE ARBITRATION
  logic [     Writers-1:0] write_request;
  logic [     Writers-1:0] write_grant;
  logic                    write_index;
  logic                    write;
  logic [  EntryWidth-1:0] write_entry;
  logic [OperandWidth-1:0] write_data;
  logic                    write_enable;
  logic                    read_enable;

  assign write_request[0] = wr_lane0.valid;
  assign write_request[1] = wr_lane1.valid;
  assign write            = |write_request;

  ak_rr_arb #(
      .NUM_REQ(Writers)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (write_request),
      .advance    (write),
      .grant      (write_grant),
      .grant_index(write_index)
  );

  assign wr_lane0.ready = write_grant[0];
  assign wr_lane1.ready = write_grant[1];

  always_comb begin
    if (write_index) begin
      write_entry = wr_lane1.entry;
      write_data  = wr_lane1.data;
    end else begin
      write_entry = wr_lane0.entry;
      write_data  = wr_lane0.data;
    end
  end

  // Entries past TRACKERS touch nothing, so a reduced build cannot alias them
  assign write_enable = write && int'(write_entry) < TRACKERS;
  assign read_enable  = rd.req_valid && int'(rd.req_entry) < TRACKERS;

  // STORAGE
  ak_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(OperandWidth)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (write_enable),
      .waddr(IndexWidth'(write_entry)),
      .wdata(write_data),
      .re   (read_enable),
      .raddr(IndexWidth'(rd.req_entry)),
      .rdata(rd.rsp_data)
  );

endmodule
