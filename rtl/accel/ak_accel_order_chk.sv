// Assertions bound into ak_accel_order.
module ak_accel_order_chk
  import ak_pkg::*;
  import ak_accel_pkg::*;
#(
    parameter int unsigned ENTRIES = 256,
    localparam int unsigned IndexWidth = $clog2(ENTRIES)
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          alloc_valid,
    input logic                                          alloc_ready,
    input logic [    AccIdWidth-1:0]                     alloc_id,
    input logic [BeatCountWidth-1:0]                     alloc_count,
    input logic [    IndexWidth-1:0]                     alloc_entry,
    input logic                                          complete_valid,
    input logic [    IndexWidth-1:0]                     complete_entry,
    input logic                                          send_valid,
    input logic                                          send_ready,
    input logic [    IndexWidth-1:0]                     send_entry,
    input logic [       ENTRIES-1:0][BeatCountWidth-1:0] remaining,
    input logic [       ENTRIES-1:0]                     head,
    input logic [               1:0]                     queue_push,
    input logic [               1:0][    IndexWidth-1:0] queue_push_entry,
    input logic [               1:0]                     queue_push_ready
);

  // MEMBERSHIP
  logic [ENTRIES-1:0] used_q;
  logic [ENTRIES-1:0] queued_q;
  logic               alloc_fire;
  logic               send_fire;

  assign alloc_fire = alloc_valid && alloc_ready;
  assign send_fire  = send_valid && send_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q   <= '0;
      queued_q <= '0;
    end else begin
      if (send_fire) begin
        used_q[send_entry]   <= 1'b0;
        queued_q[send_entry] <= 1'b0;
      end
      if (alloc_fire) begin
        used_q[alloc_entry] <= 1'b1;
      end
      for (int queue = 0; queue < 2; queue++) begin
        if (queue_push[queue]) begin
          queued_q[queue_push_entry[queue]] <= 1'b1;
        end
      end
    end
  end

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {alloc_valid, complete_valid, send_valid, send_ready}
  ))
  else $error("ak_accel_order: control unknown");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire |-> !used_q[alloc_entry] && int'(alloc_entry) < ENTRIES)
  else $error("ak_accel_order: entry %0d handed out twice", alloc_entry);

  a_alloc_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire |-> alloc_count != '0 && alloc_count <= BeatCountWidth'(MaxBeats) &&
      !$isunknown(
      alloc_id
  ))
  else $error("ak_accel_order: burst allocated with %0d beats", alloc_count);

  a_complete_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete_valid |-> used_q[complete_entry] && remaining[complete_entry] != '0)
  else $error("ak_accel_order: completion of entry %0d with no beat outstanding", complete_entry);

  a_send_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_valid |-> used_q[send_entry] && remaining[send_entry] == '0 && head[send_entry])
  else $error("ak_accel_order: entry %0d sent before it is complete and at the head", send_entry);

  // One boolean rather than an and of implications, because Verilator 5.052
  // reports a second failing arm of an and even while disable iff holds.
  a_queued_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!queue_push[0] || !queued_q[queue_push_entry[0]] && used_q[queue_push_entry[0]]) &&
      (!queue_push[1] || !queued_q[queue_push_entry[1]] && used_q[queue_push_entry[1]]) &&
      (queue_push != 2'b11 || queue_push_entry[0] != queue_push_entry[1]))
  else $error("ak_accel_order: an entry queued twice for sending");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_push & ~queue_push_ready) == '0)
  else $error("ak_accel_order: send queue overflow");

  a_send_stable :
  assert property (@(posedge clk) disable iff (!rst_n) send_valid && !send_ready |=> send_valid)
  else $error("ak_accel_order: send offer withdrawn");

endmodule
