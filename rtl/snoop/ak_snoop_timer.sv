// Snoop timeouts: a send time per slot, and one slot checked a cycle in turn.
module ak_snoop_timer
  import ak_pkg::*, ak_snoop_pkg::*;
#(
    parameter int unsigned HOSTS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [SnoopTimeoutWidth-1:0] timeout,

    input logic [    HOSTS-1:0]                     sent_valid,
    input logic [    HOSTS-1:0][SnoopSlotWidth-1:0] sent_slot,
    input logic [MaxSnoops-1:0]                     running,     // on the link and unanswered
    input logic [MaxSnoops-1:0]                     lapsed,      // expired whatever its send time

    // The engine holds the check for a cycle when it cannot take the timeout.
    input  logic                      hold,
    output logic [SnoopSlotWidth-1:0] read_slot,      // compared in this cycle
    output logic                      expired_valid,
    output logic [SnoopSlotWidth-1:0] expired_slot
);

  logic [    StampWidth-1:0]                 now_q;
  logic [     MaxSnoops-1:0][StampWidth-1:0] stamp_q;
  logic [SnoopSlotWidth-1:0]                 check_q;
  logic [SnoopSlotWidth-1:0]                 read_slot_q;
  logic [    StampWidth-1:0]                 read_stamp_q;
  logic                                      read_sent;
  logic                                      held_sent;
  logic [    StampWidth-1:0]                 elapsed;
  logic                                      over;
  logic                                      expired_valid_q;
  logic [SnoopSlotWidth-1:0]                 expired_slot_q;

  // SEND TIMES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_q <= '0;
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        if (sent_valid[host]) begin
          stamp_q[sent_slot[host]] <= now_q;
        end
      end
    end
  end

  // READ STAGE
  // The send time of the checked slot is read a cycle ahead of the compare,
  // which keeps the 64-way read and the two subtractions in separate cycles.
  // A send in the read cycle, or while the check is held, is forwarded, so
  // the compare sees the same time as the send-time array.
  always_comb begin
    read_sent = 1'b0;
    held_sent = 1'b0;
    for (int host = 0; host < HOSTS; host++) begin
      read_sent = read_sent || (sent_valid[host] && sent_slot[host] == check_q);
      held_sent = held_sent || (sent_valid[host] && sent_slot[host] == read_slot_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q     <= '0;
      read_slot_q <= '0;
    end else if (!hold) begin
      check_q     <= check_q + 1'b1;
      read_slot_q <= check_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_stamp_q <= '0;
    end else if (!hold) begin
      read_stamp_q <= read_sent ? now_q : stamp_q[check_q];
    end else if (held_sent) begin
      read_stamp_q <= now_q;
    end
  end

  // CHECK
  // A slot taken without a tag was never sent and has no send time, so it is
  // over at its first check.
  assign elapsed = now_q - read_stamp_q;
  assign over    = running[read_slot_q] && (lapsed[read_slot_q] || elapsed >= StampWidth'(timeout));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expired_valid_q <= 1'b0;
      expired_slot_q  <= '0;
    end else if (!hold) begin
      expired_valid_q <= over;
      expired_slot_q  <= read_slot_q;
    end
  end

  assign read_slot     = read_slot_q;
  assign expired_valid = expired_valid_q;
  assign expired_slot  = expired_slot_q;

endmodule
