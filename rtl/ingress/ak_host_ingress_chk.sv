// Assertions bound into ak_host_ingress.
module ak_host_ingress_chk
  import ak_pkg::*;
#(
    parameter source_e SOURCE = SrcHost0,
    parameter bit TWO_HOSTS = 1'b0,
    parameter int unsigned REQUEST_DEPTH = 4,
    parameter int unsigned WRITEBACK_DEPTH = 4,
    localparam int unsigned RequestHeldWidth = $clog2(REQUEST_DEPTH + 1),
    localparam int unsigned WritebackHeldWidth = $clog2(WRITEBACK_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic opened,
    input logic credit_enable,

    // HOST SIDE
    input logic       req_valid,
    input logic       req_ready,
    input logic [3:0] req_opcode,
    input logic       req_credit,
    input logic       req_wb_credit,
    input logic       rwd_valid,
    input logic       rwd_ready,
    input logic [3:0] rwd_opcode,
    input logic       rwd_last,
    input logic       rwd_credit,
    input logic       rwd_wb_credit,
    input logic       birsp_valid,
    input logic       birsp_ready,
    input logic       birsp_credit,

    // PATHS
    input logic [  RequestHeldWidth-1:0] request_held,
    input logic [WritebackHeldWidth-1:0] writeback_held,
    input logic                          queue_push_valid,
    input logic                          queue_push_writeback,
    input logic                          request_push_ready,
    input logic                          writeback_push_ready,
    input logic                          release_valid,
    input logic                          release_writeback,

    // ALLOCATION
    input logic                        alloc_valid,
    input logic                        alloc_ready,
    input logic                        alloc_ready_writeback,
    /* verilator lint_off UNUSEDSIGNAL */  // the checks read some fields only
    input alloc_req_t                  alloc_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [EntryWidth-1:0] alloc_entry,
    input logic                        alloc_fill_valid,
    input logic       [EntryWidth-1:0] alloc_fill_entry,
    input logic                        route_valid,
    input logic       [EntryWidth-1:0] route_entry,
    input logic       [EntryWidth-1:0] route_slot,

    // SLOT WRITES
    input logic                    lbuf_valid,
    input logic                    lbuf_ready,
    input logic [  EntryWidth-1:0] lbuf_entry,
    input logic [   LineWidth-1:0] lbuf_data,
    input logic                    opbuf_valid,
    input logic                    opbuf_ready,
    input logic [  EntryWidth-1:0] opbuf_entry,
    input logic [OperandWidth-1:0] opbuf_data,

    // ERRORS
    input logic        rsp_valid,
    input logic        rsp_ready,
    input rsp_t        rsp,
    input logic        log_valid,
    input logic        log_ready,
    input elog_entry_t log_entry,

    // SNOOP RESPONSES
    input logic                       birsp_out_valid,
    input logic                       birsp_out_ready,
    input birsp_t                     birsp_out,
    input logic   [SnoopTagWidth-1:0] birsp_tag,
    input logic                       birsp_arrived,
    input logic   [SnoopTagWidth-1:0] birsp_arrived_tag
);

  localparam int unsigned Slots = 1 << EntryWidth;
  localparam int unsigned HeldWidth = 8;
  localparam int unsigned CountWidth = 32;
  localparam int unsigned MarkDepth = 32;
  localparam int unsigned MarkPtrWidth = $clog2(MarkDepth);

  logic [   HeldWidth-1:0] req_held_q;  // credits the host holds
  logic [   HeldWidth-1:0] req_wb_held_q;
  logic [   HeldWidth-1:0] rwd_held_q;
  logic [   HeldWidth-1:0] rwd_wb_held_q;
  logic                    req_class_writeback;
  logic                    rwd_class_writeback;
  logic                    tail_writeback_q;  // class of the malformed RwD message
  logic [   HeldWidth-1:0] birsp_held_q;

  logic                    is_writeback;
  logic                    alloc_fire;
  logic                    owes_fill;
  logic                    wr_evict_fire;
  logic [       Slots-1:0] write_owed_q;  // slot data still to be written
  logic [       Slots-1:0] report_owed_q;  // fill report still to be made
  logic [       Slots-1:0] route_owed_q;  // WR_EVICT waiting for its route
  logic [       Slots-1:0] routed_q;  // WR_EVICT routed, fill report to come

  logic                    tail_q;  // inside a malformed RwD message
  logic [             1:0] arrivals;
  logic [             1:0] resolutions;
  logic [  CountWidth-1:0] arrived_q;
  logic [  CountWidth-1:0] resolved_q;
  logic [  CountWidth-1:0] mark_q                                                  [MarkDepth];
  logic [MarkPtrWidth-1:0] mark_write_q;
  logic [MarkPtrWidth-1:0] mark_read_q;

  // CREDIT MODEL
  // A beat dropped after a beat with last low belongs to that beat's class.
  assign req_class_writeback = req_opcode == OpEvict;
  assign rwd_class_writeback = tail_q ? tail_writeback_q : (rwd_opcode == OpWrEvict);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_writeback_q <= 1'b0;
    end else if (rwd_valid && rwd_ready) begin
      tail_writeback_q <= rwd_class_writeback;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_held_q    <= '0;
      req_wb_held_q <= '0;
      rwd_held_q    <= '0;
      rwd_wb_held_q <= '0;
      birsp_held_q  <= '0;
    end else begin
      req_held_q <= req_held_q + HeldWidth'(req_credit)
          - HeldWidth'(req_valid && req_ready && !req_class_writeback);
      req_wb_held_q <= req_wb_held_q + HeldWidth'(req_wb_credit)
          - HeldWidth'(req_valid && req_ready && req_class_writeback);
      rwd_held_q <= rwd_held_q + HeldWidth'(rwd_credit)
          - HeldWidth'(rwd_valid && rwd_ready && !rwd_class_writeback);
      rwd_wb_held_q <= rwd_wb_held_q + HeldWidth'(rwd_wb_credit)
          - HeldWidth'(rwd_valid && rwd_ready && rwd_class_writeback);
      birsp_held_q <= birsp_held_q + HeldWidth'(birsp_credit)
          - HeldWidth'(birsp_valid && birsp_ready);
    end
  end

  // RESET
  // The check starts one reset edge into reset, because the flops hold their
  // start-up values until that edge.
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !req_ready && !rwd_ready && !birsp_ready && !req_credit && !req_wb_credit &&
      !rwd_credit && !rwd_wb_credit && !birsp_credit && !alloc_valid && !rsp_valid && !log_valid && !lbuf_valid && !opbuf_valid)
  else $error("ak_host_ingress: output active in reset");

  // CREDITS
  a_req_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) req_held_q <= HeldWidth'(ReqCredits))
  else $error("ak_host_ingress: more Req credits returned than granted");

  a_req_wb_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_wb_held_q <= HeldWidth'(ReqWritebackCredits))
  else $error("ak_host_ingress: more Req writeback credits returned than granted");

  a_rwd_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) rwd_held_q <= HeldWidth'(RwdCredits))
  else $error("ak_host_ingress: more RwD credits returned than granted");

  a_rwd_wb_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      rwd_wb_held_q <= HeldWidth'(RwdWritebackCredits))
  else $error("ak_host_ingress: more RwD writeback credits returned than granted");

  a_birsp_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) birsp_held_q <= HeldWidth'(BirspCredits))
  else $error("ak_host_ingress: more BIRsp credits returned than granted");

  a_no_credit_before_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_credit || req_wb_credit || rwd_credit || rwd_wb_credit || birsp_credit) |->
      credit_enable)
  else $error("ak_host_ingress: credit returned before init done and enable");

  // Ready follows the class of the message offered, so these checks hold
  // while valid is high.
  a_req_ready_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      opened && req_valid && !req_class_writeback && (req_held_q != '0) |-> req_ready)
  else $error("ak_host_ingress: Req ready low while the host holds a request credit");

  a_req_ready_with_wb_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      opened && req_valid && req_class_writeback && (req_wb_held_q != '0) |-> req_ready)
  else $error("ak_host_ingress: Req ready low while the host holds a writeback credit");

  a_rwd_ready_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      opened && rwd_valid && !rwd_class_writeback && (rwd_held_q != '0) |-> rwd_ready)
  else $error("ak_host_ingress: RwD ready low while the host holds a request credit");

  a_rwd_ready_with_wb_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      opened && rwd_valid && rwd_class_writeback && (rwd_wb_held_q != '0) |-> rwd_ready)
  else $error("ak_host_ingress: RwD ready low while the host holds a writeback credit");

  a_birsp_ready_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      opened && (birsp_held_q != '0) |-> birsp_ready)
  else $error("ak_host_ingress: BIRsp ready low while the host holds a credit");

  // PATHS
  // A path takes a message only when its queue could hold every message
  // counted on it, so neither path stalls the shared stages.
  a_request_held_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_held <= RequestHeldWidth'(REQUEST_DEPTH))
  else $error("ak_host_ingress: more requests past the FIFOs than their queue holds");

  a_writeback_held_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback_held <= WritebackHeldWidth'(WRITEBACK_DEPTH))
  else $error("ak_host_ingress: more writebacks past the FIFOs than their queue holds");

  a_request_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push_valid && !queue_push_writeback |-> request_push_ready)
  else $error("ak_host_ingress: request checked with its allocation queue full");

  a_writeback_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push_valid && queue_push_writeback |-> writeback_push_ready)
  else $error("ak_host_ingress: writeback checked with its allocation queue full");

  a_one_leaves_checks :
  assert property (@(posedge clk) disable iff (!rst_n) !(queue_push_valid && release_valid))
  else $error("ak_host_ingress: message both allocated and released");

  // ALLOCATION HANDSHAKE
  // A writeback goes on ready_writeback and every other request on ready.
  // Valid is raised only when the ready of its kind is high, so every valid
  // cycle is a handshake and a writeback never waits on ready.
  assign is_writeback = alloc_req.op inside {TrkEvict, TrkWrEvict};
  assign alloc_fire = alloc_valid && (is_writeback ? alloc_ready_writeback : alloc_ready);
  assign owes_fill = alloc_req.has_data || alloc_req.has_operand;
  assign wr_evict_fire = alloc_fire && (alloc_req.op == TrkWrEvict);

  a_alloc_goes :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_fire)
  else $error("ak_host_ingress: allocation offered while its ready is low");

  a_alloc_source :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_req.source == SOURCE)
  else $error("ak_host_ingress: allocation request with a foreign source");

  a_alloc_op :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |->
      alloc_req.op inside {TrkRd, TrkRdShared, TrkRdExcl, TrkEvict, TrkWr, TrkWrEvict, TrkAtomic})
  else $error("ak_host_ingress: allocation of an operation ingress does not accept");

  a_alloc_data :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |->
      (alloc_req.has_data == (alloc_req.op inside {TrkWr, TrkWrEvict})) &&
      (alloc_req.has_operand == (alloc_req.op == TrkAtomic)))
  else $error("ak_host_ingress: data flags do not match the operation");

  a_alloc_poison_with_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_req.poison |-> alloc_req.has_data || alloc_req.has_operand)
  else $error("ak_host_ingress: poison on a request without data");

  a_shared_two_hosts :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !alloc_req.shared || TWO_HOSTS)
  else $error("ak_host_ingress: shared window hit in a build without one");

  // SLOT FILL
  // A request writes its own slot. A WR_EVICT writes the slot of its route,
  // which is its own or that of the entry it merges into, and then reports
  // the fill of its own entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_owed_q  <= '0;
      report_owed_q <= '0;
      route_owed_q  <= '0;
      routed_q      <= '0;
    end else begin
      if (lbuf_valid && lbuf_ready) begin
        write_owed_q[lbuf_entry] <= 1'b0;
      end
      if (opbuf_valid && opbuf_ready) begin
        write_owed_q[opbuf_entry] <= 1'b0;
      end
      if (alloc_fill_valid) begin
        report_owed_q[alloc_fill_entry] <= 1'b0;
        routed_q[alloc_fill_entry] <= 1'b0;
      end
      if (route_valid) begin
        route_owed_q[route_entry] <= 1'b0;
        routed_q[route_entry] <= 1'b1;
        write_owed_q[route_slot] <= 1'b1;
      end
      if (alloc_fire && owes_fill) begin
        report_owed_q[alloc_entry] <= 1'b1;
        if (alloc_req.op == TrkWrEvict) begin
          route_owed_q[alloc_entry] <= 1'b1;
        end else begin
          write_owed_q[alloc_entry] <= 1'b1;
        end
      end
    end
  end

  a_fill_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fill_valid |-> report_owed_q[alloc_fill_entry])
  else $error("ak_host_ingress: fill reported for an entry that owes none");

  a_lbuf_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) lbuf_valid |-> write_owed_q[lbuf_entry])
  else $error("ak_host_ingress: line write to a slot that is owed no data");

  a_opbuf_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) opbuf_valid |-> write_owed_q[opbuf_entry])
  else $error("ak_host_ingress: operand write to an entry that owes no operand");

  a_lbuf_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_valid && !lbuf_ready |=> lbuf_valid && $stable(
      lbuf_entry
  ) && $stable(
      lbuf_data
  ))
  else $error("ak_host_ingress: line write dropped or changed before ready");

  a_opbuf_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      opbuf_valid && !opbuf_ready |=> opbuf_valid && $stable(
      opbuf_entry
  ) && $stable(
      opbuf_data
  ))
  else $error("ak_host_ingress: operand write dropped or changed before ready");

  a_fill_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lbuf_valid && lbuf_ready) || (opbuf_valid && opbuf_ready) |=> alloc_fill_valid)
  else $error("ak_host_ingress: slot written without a fill report");

  // WRITEBACK ROUTES
  // The tracker routes each WR_EVICT once, at least a cycle after its
  // handshake, and ingress reports its fill only after the route.
  a_route_owed :
  assert property (@(posedge clk) disable iff (!rst_n) route_valid |-> route_owed_q[route_entry])
  else $error("ak_host_ingress: route for an entry that is no unrouted WR_EVICT");

  a_route_new_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_evict_fire |-> !route_owed_q[alloc_entry] && !routed_q[alloc_entry])
  else $error("ak_host_ingress: WR_EVICT allocated to an entry still owed a route or a fill");

  a_writeback_fill_after_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fill_valid |-> !route_owed_q[alloc_fill_entry])
  else $error("ak_host_ingress: WR_EVICT fill reported before its route");

  // SNOOP RESPONSE ORDER
  // A BIRsp may leave only once as many writebacks have been allocated,
  // routed and written, or refused by the checks, as had arrived up to its
  // own arrival. Every writeback ahead resolves before the response, so the
  // counts must agree even though writebacks finish out of order.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q <= 1'b0;
    end else if (rwd_valid && rwd_ready) begin
      tail_q <= !rwd_last;
    end
  end

  assign arrivals = 2'(req_valid && req_ready && (req_opcode == OpEvict)) +
      2'(rwd_valid && rwd_ready && !tail_q && (rwd_opcode == OpWrEvict));
  assign resolutions = 2'(release_valid && release_writeback) +
      2'(alloc_fire && (alloc_req.op == TrkEvict)) +
      2'(alloc_fill_valid && routed_q[alloc_fill_entry]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived_q    <= '0;
      resolved_q   <= '0;
      mark_write_q <= '0;
      mark_read_q  <= '0;
    end else begin
      arrived_q  <= arrived_q + CountWidth'(arrivals);
      resolved_q <= resolved_q + CountWidth'(resolutions);
      if (birsp_valid && birsp_ready) begin
        mark_write_q <= mark_write_q + 1'b1;
      end
      if (birsp_out_valid && birsp_out_ready) begin
        mark_read_q <= mark_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (birsp_valid && birsp_ready) begin
      mark_q[mark_write_q] <= arrived_q + CountWidth'(arrivals);
    end
  end

  a_birsp_behind_writebacks :
  assert property (@(posedge clk) disable iff (!rst_n) birsp_out_valid && birsp_out_ready |->
      resolved_q + CountWidth'(resolutions) >= mark_q[mark_read_q])
  else $error("ak_host_ingress: snoop response passed a writeback that arrived before it");

  // The engine stops a snoop's timer on the arrival report, which must not
  // wait for the writebacks that hold the response itself.
  a_birsp_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> birsp_arrived == $past(
      birsp_valid && birsp_ready
  ))
  else $error("ak_host_ingress: snoop response arrival not reported the next cycle");

  a_birsp_arrival_tag :
  assert property (@(posedge clk) disable iff (!rst_n) birsp_valid && birsp_ready |=>
      birsp_arrived_tag == $past(
      birsp_tag
  ))
  else $error("ak_host_ingress: snoop response arrival reported with another tag");

  a_birsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      birsp_out_valid && !birsp_out_ready |=> birsp_out_valid && $stable(
      birsp_out
  ))
  else $error("ak_host_ingress: snoop response dropped or changed before ready");

  // ERROR RESPONSE AND LOG
  a_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ))
  else $error("ak_host_ingress: error response dropped or changed before ready");

  a_rsp_is_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> (rsp.kind == RspErr) && (rsp.code != ErrNone) && (rsp.source == SOURCE))
  else $error("ak_host_ingress: error response without an error code");

  a_log_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_valid && !log_ready |=> log_valid && $stable(
      log_entry
  ))
  else $error("ak_host_ingress: log entry dropped or changed before ready");

  a_log_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_valid |-> (log_entry.class_id != ElogNone) && (log_entry.source == SOURCE))
  else $error("ak_host_ingress: log entry without a class");

endmodule
