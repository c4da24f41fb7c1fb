// Allocation queues of requests and writebacks, and the writeback data routes.
module ak_ingress_lane
  import ak_pkg::*;
  import ak_ingress_pkg::*;
#(
    parameter int unsigned REQUEST_DEPTH = 4,
    parameter int unsigned WRITEBACK_DEPTH = 4,
    parameter int unsigned ROUTE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // FROM THE CHECKS
    input  logic       push_valid,
    input  logic       push_writeback,
    input  lane_word_t push,
    output logic       request_push_ready,
    output logic       writeback_push_ready,

    // ALLOCATION
    output logic                        alloc_valid,
    input  logic                        alloc_ready,
    input  logic                        alloc_ready_writeback,
    output alloc_req_t                  alloc_req,
    input  logic       [EntryWidth-1:0] alloc_entry,
    input  logic                        route_valid,
    input  logic       [EntryWidth-1:0] route_entry,
    input  logic       [EntryWidth-1:0] route_slot,

    output logic    request_fire,
    output logic    writeback_fire,
    output logic    evict_done,        // an EVICT was allocated
    output ticket_t evict_done_ticket,

    // SLOT FILL
    output logic  fill_push_valid,
    input  logic  fill_push_ready,
    output fill_t fill_push
);

  localparam int unsigned RequestCountWidth = $clog2(REQUEST_DEPTH + 1);
  localparam int unsigned WritebackCountWidth = $clog2(WRITEBACK_DEPTH + 1);
  localparam int unsigned RouteIndexWidth = ROUTE_DEPTH > 1 ? $clog2(ROUTE_DEPTH) : 1;

  logic                                                 request_valid;
  lane_word_t                                           request_head;
  logic                                                 writeback_valid;
  lane_word_t                                           writeback_head;
  logic       [  RequestCountWidth-1:0]                 unused_request_count;
  logic       [WritebackCountWidth-1:0]                 unused_writeback_count;
  ticket_t                                              unused_request_ticket;
  logic                                                 unused_request_full;
  logic                                                 unused_request_empty;
  logic                                                 unused_writeback_full;
  logic                                                 unused_writeback_empty;

  logic                                                 request_fill;
  logic                                                 request_go;
  logic                                                 writeback_route;
  logic                                                 writeback_go;

  logic       [        ROUTE_DEPTH-1:0]                 held_q;  // WR_EVICT data kept here
  logic       [        ROUTE_DEPTH-1:0]                 routed_q;  // its route has come
  logic       [        ROUTE_DEPTH-1:0][EntryWidth-1:0] owner_q;
  logic       [        ROUTE_DEPTH-1:0][EntryWidth-1:0] slot_q;
  ticket_t    [        ROUTE_DEPTH-1:0]                 ticket_q;
  logic       [        ROUTE_DEPTH-1:0][ LineWidth-1:0] data_q;
  logic                                                 route_room;
  logic       [    RouteIndexWidth-1:0]                 free_index;
  logic                                                 route_send;
  logic       [    RouteIndexWidth-1:0]                 send_index;
  logic       [        ROUTE_DEPTH-1:0]                 route_match;
  logic                                                 keep;
  logic                                                 send;

  // QUEUES
  // The heads are registered because they drive the tracker's allocation
  // stage directly.
  ak_fifo #(
      .WIDTH     ($bits(lane_word_t)),
      .DEPTH     (REQUEST_DEPTH),
      .OUTPUT_REG(1'b1)
  ) u_request_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid && !push_writeback),
      .push_ready(request_push_ready),
      .push_data (push),
      .pop_valid (request_valid),
      .pop_ready (request_fire),
      .pop_data  (request_head),
      .count     (unused_request_count),
      .full      (unused_request_full),
      .empty     (unused_request_empty)
  );

  ak_fifo #(
      .WIDTH     ($bits(lane_word_t)),
      .DEPTH     (WRITEBACK_DEPTH),
      .OUTPUT_REG(1'b1)
  ) u_writeback_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid && push_writeback),
      .push_ready(writeback_push_ready),
      .push_data (push),
      .pop_valid (writeback_valid),
      .pop_ready (writeback_fire),
      .pop_data  (writeback_head),
      .count     (unused_writeback_count),
      .full      (unused_writeback_full),
      .empty     (unused_writeback_empty)
  );

  assign unused_request_ticket = request_head.ticket;

  // LANE PORT
  // Valid is raised only for a head whose own ready is high, so a writeback
  // goes whenever the host's reserve has room, whatever the quota says.
  assign writeback_route = writeback_head.alloc.op == TrkWrEvict;
  assign writeback_go = writeback_valid && alloc_ready_writeback &&
      (!writeback_route || route_room);

  assign request_fill = request_head.alloc.has_data || request_head.alloc.has_operand;
  assign request_go = request_valid && alloc_ready &&
      (!request_fill || (fill_push_ready && !route_send));

  assign alloc_valid = writeback_go || request_go;
  assign alloc_req = writeback_go ? writeback_head.alloc : request_head.alloc;
  assign writeback_fire = writeback_go;
  assign request_fire = request_go && !writeback_go;

  assign evict_done = writeback_fire && !writeback_route;
  assign evict_done_ticket = writeback_head.ticket;

  // ROUTE TABLE
  always_comb begin
    route_room = 1'b0;
    free_index = '0;
    for (int i = ROUTE_DEPTH - 1; i >= 0; i--) begin
      if (!held_q[i]) begin
        route_room = 1'b1;
        free_index = RouteIndexWidth'(i);
      end
    end
  end

  always_comb begin
    route_send = 1'b0;
    send_index = '0;
    for (int i = ROUTE_DEPTH - 1; i >= 0; i--) begin
      if (held_q[i] && routed_q[i]) begin
        route_send = 1'b1;
        send_index = RouteIndexWidth'(i);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ROUTE_DEPTH; i++) begin
      route_match[i] = route_valid && held_q[i] && !routed_q[i] && (owner_q[i] == route_entry);
    end
  end

  assign keep = writeback_fire && writeback_route;
  assign send = route_send && fill_push_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q   <= '0;
      routed_q <= '0;
    end else begin
      for (int i = 0; i < ROUTE_DEPTH; i++) begin
        if (keep && (free_index == RouteIndexWidth'(i))) begin
          held_q[i]   <= 1'b1;
          routed_q[i] <= 1'b0;
        end else if (send && (send_index == RouteIndexWidth'(i))) begin
          held_q[i]   <= 1'b0;
          routed_q[i] <= 1'b0;
        end else if (route_match[i]) begin
          routed_q[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_q  <= '0;
      ticket_q <= '0;
      slot_q   <= '0;
    end else begin
      for (int i = 0; i < ROUTE_DEPTH; i++) begin
        if (keep && (free_index == RouteIndexWidth'(i))) begin
          owner_q[i]  <= alloc_entry;
          ticket_q[i] <= writeback_head.ticket;
        end
        if (route_match[i]) begin
          slot_q[i] <= route_slot;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ROUTE_DEPTH; i++) begin
      if (keep && (free_index == RouteIndexWidth'(i))) begin
        data_q[i] <= writeback_head.data;
      end
    end
  end

  // SLOT FILL
  // A routed writeback goes first, so that a snoop response held behind it
  // waits no longer than it must.
  assign fill_push_valid = route_send || (request_fire && request_fill);

  always_comb begin
    if (route_send) begin
      fill_push.operand   = 1'b0;
      fill_push.entry     = slot_q[send_index];
      fill_push.report    = owner_q[send_index];
      fill_push.writeback = 1'b1;
      fill_push.ticket    = ticket_q[send_index];
      fill_push.data      = data_q[send_index];
    end else begin
      fill_push.operand   = request_head.alloc.has_operand;
      fill_push.entry     = alloc_entry;
      fill_push.report    = alloc_entry;
      fill_push.writeback = 1'b0;
      fill_push.ticket    = '0;
      fill_push.data      = request_head.data;
    end
  end

endmodule
