// BISnp queue that holds each snoop behind the responses accepted before it.
module ak_egress_snoop
  import ak_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned HELD_WIDTH = 3
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   snoop_valid,
    output logic   snoop_ready,
    input  bisnp_t snoop,
    output logic   snoop_sent,

    // RESPONSES AHEAD
    input logic [HELD_WIDTH-1:0] ndr_held_next,
    input logic                  ndr_sent,
    input logic [HELD_WIDTH-1:0] drs_held_next,
    input logic                  drs_sent,

    output logic                     bisnp_valid,
    input  logic                     bisnp_ready,
    output logic [              1:0] bisnp_opcode,
    output logic [SnoopTagWidth-1:0] bisnp_tag,
    output logic [HostAddrWidth-1:0] bisnp_addr,
    input  logic                     bisnp_credit
);

  localparam int unsigned PtrWidth = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  bisnp_t [        DEPTH-1:0]                 snoop_q;
  logic   [        DEPTH-1:0][HELD_WIDTH-1:0] ndr_ahead_q;  // NDR messages still to leave first
  logic   [        DEPTH-1:0][HELD_WIDTH-1:0] drs_ahead_q;
  logic   [     PtrWidth-1:0]                 write_q;
  logic   [     PtrWidth-1:0]                 read_q;
  logic   [   CountWidth-1:0]                 count_q;
  logic                                       push;
  logic                                       pop;
  logic                                       head_valid;
  logic                                       head_clear;
  logic                                       credit_avail;
  logic   [TxCreditWidth-1:0]                 unused_credit_count;

  function automatic logic [PtrWidth-1:0] next_pointer(logic [PtrWidth-1:0] pointer);
    return (pointer == PtrWidth'(DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign snoop_ready = count_q != CountWidth'(DEPTH);
  assign push = snoop_valid && snoop_ready;
  assign pop = bisnp_valid && bisnp_ready;
  assign head_valid = count_q != '0;

  // QUEUE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_q <= next_pointer(write_q);
      end
      if (pop) begin
        read_q <= next_pointer(read_q);
      end
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoop_q <= '0;
    end else if (push) begin
      snoop_q[write_q] <= snoop;
    end
  end

  // RESPONSES AHEAD
  // Each channel leaves in acceptance order, so the count of messages held at
  // the snoop's acceptance falls by one with every message sent after it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ndr_ahead_q <= '0;
      drs_ahead_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push && (write_q == PtrWidth'(i))) begin
          ndr_ahead_q[i] <= ndr_held_next;
          drs_ahead_q[i] <= drs_held_next;
        end else begin
          if (ndr_sent && (ndr_ahead_q[i] != '0)) begin
            ndr_ahead_q[i] <= ndr_ahead_q[i] - 1'b1;
          end
          if (drs_sent && (drs_ahead_q[i] != '0)) begin
            drs_ahead_q[i] <= drs_ahead_q[i] - 1'b1;
          end
        end
      end
    end
  end

  assign head_clear = (ndr_ahead_q[read_q] == '0) && (drs_ahead_q[read_q] == '0);

  // LINK
  ak_credit_tx #(
      .MAX_CREDITS((1 << TxCreditWidth) - 1)
  ) u_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .credit_in   (bisnp_credit),
      .consume     (pop),
      .credit_avail(credit_avail),
      .credit_count(unused_credit_count)
  );

  assign bisnp_valid  = head_valid && head_clear && credit_avail;
  assign bisnp_opcode = snoop_q[read_q].opcode;
  assign bisnp_tag    = snoop_q[read_q].tag;
  assign bisnp_addr   = snoop_q[read_q].addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoop_sent <= 1'b0;
    end else begin
      snoop_sent <= pop;
    end
  end

endmodule
