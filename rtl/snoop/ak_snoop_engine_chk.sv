// Assertions on the back-invalidate engine handshakes, capacity and completions.
module ak_snoop_engine_chk
  import ak_pkg::*, ak_snoop_pkg::*;
#(
    parameter  int unsigned HOSTS         = 2,
    parameter  int unsigned BACKLOG_WIDTH = 8,
    parameter  int unsigned SET_BITS      = 12,
    localparam int unsigned SlotsPerHost  = MaxSnoops / HOSTS,
    localparam int unsigned CountWidth    = SnoopSlotWidth + 1,
    localparam int unsigned AgeWidth      = 8
) (
    input logic clk,
    input logic rst_n,

    // TRACKER
    input logic                            req_valid,
    input logic                            req_ready,
    input snoop_req_t                      req,
    input logic                            done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input snoop_done_t                     done,                   // entry and dirty only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            land_valid,
    input logic                            land_ready,
    input logic        [   EntryWidth-1:0] land_entry,
    input logic                            wb_check_live,
    input logic                            wb_check_set_answered,
    input logic                            wb_check_valid,
    input logic        [        HOSTS-1:0] wb_check_host,
    input logic        [LineAddrWidth-1:0] wb_check_line,

    // FILTER
    input logic                            setinv_valid,
    input logic                            setinv_ready,
    input setinv_req_t                     setinv_req,
    input logic                            setinv_done_valid,
    input logic        [SetInvIdWidth-1:0] setinv_done_id,

    // HOSTS
    input logic   [HOSTS-1:0] snp_valid,
    input logic   [HOSTS-1:0] snp_ready,
    input bisnp_t [HOSTS-1:0] snp,
    input logic   [HOSTS-1:0] rsp_valid,
    input logic   [HOSTS-1:0] rsp_ready,
    input birsp_t [HOSTS-1:0] rsp,

    // LINE BUFFER AND ERROR LOG
    input logic                         lbuf_valid,
    input logic                         lbuf_ready,
    input logic        [EntryWidth-1:0] lbuf_entry,
    input logic        [ LineWidth-1:0] lbuf_data,
    input logic                         elog_valid,
    input logic                         elog_ready,
    input elog_entry_t                  elog_entry,

    // INSIDE
    input logic [HOSTS-1:0] accept_targets,
    input logic [HOSTS-1:0] slot_offer_valid,
    input logic [HOSTS-1:0] tag_offer_valid,
    input logic [HOSTS-1:0] tagless,
    input logic [HOSTS-1:0] issue_overflow,
    input logic [HOSTS-1:0] sent_unknown,
    input logic [BACKLOG_WIDTH-1:0] sent_backlog,

    // SLOTS
    input slot_state_e [     MaxSnoops-1:0]                     slot_state,
    input logic        [         HOSTS-1:0]                     issued_valid,
    input logic        [         HOSTS-1:0][SnoopSlotWidth-1:0] issued_slot,
    input logic        [         HOSTS-1:0]                     sent_valid,
    input logic        [         HOSTS-1:0][SnoopSlotWidth-1:0] sent_slot,
    input logic                                                 resolve_valid,
    input logic        [SnoopSlotWidth-1:0]                     resolve_slot,
    input logic                                                 timeout_fire,

    // TIMEOUT CHECK
    input logic [         HOSTS-1:0]                     arrival_hit,
    input logic [         HOSTS-1:0][SnoopSlotWidth-1:0] arrival_slot,
    input logic [SnoopSlotWidth-1:0]                     check_slot,     // compared this cycle
    input logic [     MaxSnoops-1:0]                     running,
    input logic                                          check_held,
    input logic                                          expired_valid,
    input logic                                          expired_live,
    input logic                                          check_live,

    // QUARANTINE AND REGRANTS
    input logic [QuarantineBoundWidth-1:0]                        quarantine_bound,
    input logic [               HOSTS-1:0]                        tag_timeout,
    input logic [       SnoopTagWidth-1:0]                        timeout_tag,
    input logic                                                   timeout_set,
    input logic [       LineAddrWidth-1:0]                        timeout_line,
    input logic [               HOSTS-1:0]                        tag_free,
    input logic                                                   free_late,
    input logic [       SnoopTagWidth-1:0]                        free_tag,
    input logic [               HOSTS-1:0][FilterResultPorts-1:0] grant_valid,
    input logic [   FilterResultPorts-1:0][    LineAddrWidth-1:0] grant_line,
    input logic [               HOSTS-1:0]                        wb_quarantined
);

  localparam logic [NumHosts-1:0] BuildHosts = NumHosts'((1 << HOSTS) - 1);

  logic                                   req_fire;
  logic                                   setinv_fire;
  logic                                   land_fire;
  logic                                   lbuf_fire;

  logic [MaxTrackers-1:0]                 pending_q;  // snoop accepted, done not yet sent
  logic [MaxTrackers-1:0][     HOSTS-1:0] targets_q;
  logic [MaxTrackers-1:0]                 granted_q;  // landing granted, line not yet written
  logic [MaxTrackers-1:0]                 written_q;  // dirty line written for the request
  logic [ SetInvLive-1:0]                 setinv_pending_q;
  logic [ SetInvLive-1:0][     HOSTS-1:0] setinv_targets_q;
  logic [      HOSTS-1:0][CountWidth-1:0] held_q;  // targets held per host
  logic [      HOSTS-1:0][CountWidth-1:0] held_next;
  logic [   CountWidth:0]                 held_total;

  assign req_fire    = req_valid && req_ready;
  assign setinv_fire = setinv_valid && setinv_ready;
  assign land_fire   = land_valid && land_ready;
  assign lbuf_fire   = lbuf_valid && lbuf_ready;

  // REQUEST BOOKKEEPING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q        <= '0;
      granted_q        <= '0;
      written_q        <= '0;
      setinv_pending_q <= '0;
      setinv_targets_q <= '0;
    end else begin
      if (done_valid) begin
        pending_q[done.entry] <= 1'b0;
        granted_q[done.entry] <= 1'b0;
        written_q[done.entry] <= 1'b0;
      end
      if (req_fire) begin
        pending_q[req.entry] <= 1'b1;
        targets_q[req.entry] <= req.hosts[HOSTS-1:0];
      end
      if (land_fire) begin
        granted_q[land_entry] <= 1'b1;
      end
      if (lbuf_fire) begin
        granted_q[lbuf_entry] <= 1'b0;
        written_q[lbuf_entry] <= 1'b1;
      end
      if (setinv_done_valid) begin
        setinv_pending_q[setinv_done_id] <= 1'b0;
      end
      if (setinv_fire) begin
        setinv_pending_q[setinv_req.id] <= 1'b1;
        setinv_targets_q[setinv_req.id] <= setinv_req.hosts[HOSTS-1:0];
      end
    end
  end

  // TARGETS HELD PER HOST
  // A target is held from the cycle its request takes its slots, which for
  // a request that waited is after the port handshake, to the done of that
  // request.
  always_comb begin
    held_total = '0;
    for (int host = 0; host < HOSTS; host++) begin
      held_next[host] = held_q[host];
      if (accept_targets[host]) begin
        held_next[host] = held_next[host] + 1'b1;
      end
      if (done_valid && targets_q[done.entry][host]) begin
        held_next[host] = held_next[host] - 1'b1;
      end
      if (setinv_done_valid && setinv_targets_q[setinv_done_id][host]) begin
        held_next[host] = held_next[host] - 1'b1;
      end
      held_total = held_total + (CountWidth + 1)'(held_next[host]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_next;
    end
  end

  for (genvar host = 0; host < HOSTS; host++) begin : g_host
    host_cap :
    assert property (@(posedge clk) disable iff (!rst_n) held_next[host] <= CountWidth'(SlotsPerHost))
    else $error("ak_snoop_engine: host %0d holds more than %0d snoops", host, SlotsPerHost);

    snoop_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        snp_valid[host] && !snp_ready[host] |=> snp_valid[host] && $stable(
        snp[host]
    ))
    else $error("ak_snoop_engine: BISnp to host %0d changed before egress took it", host);

    response_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_valid[host] && !rsp_ready[host] |=> rsp_valid[host] && $stable(
        rsp[host]
    ))
    else $error("ak_snoop_engine: BIRsp from host %0d changed before it was taken", host);

    take_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept_targets[host] |-> slot_offer_valid[host] && (tag_offer_valid[host] || tagless[host]))
    else $error("ak_snoop_engine: target of host %0d accepted without a free slot and tag", host);

    tagless_slot_not_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        issued_valid[host] |-> slot_state[issued_slot[host]] != SlotTagless)
    else $error("ak_snoop_engine: tagless slot %0d went to egress", issued_slot[host]);

    tagless_slot_not_sent :
    assert property (@(posedge clk) disable iff (!rst_n)
        sent_valid[host] |-> slot_state[sent_slot[host]] != SlotTagless)
    else $error("ak_snoop_engine: tagless slot %0d reported sent", sent_slot[host]);

    tagless_take :
    cover property (@(posedge clk) disable iff (!rst_n) accept_targets[host] && tagless[host]);

    queues_in_bounds :
    assert property (@(posedge clk) disable iff (!rst_n) !issue_overflow[host])
    else $error("ak_snoop_engine: issue queue of host %0d overflowed", host);

    sent_known :
    assert property (@(posedge clk) disable iff (!rst_n) !sent_unknown[host])
    else $error("ak_snoop_engine: egress of host %0d reported a snoop it was not given", host);
  end

  total_cap :
  assert property (@(posedge clk) disable iff (!rst_n) held_total <= (CountWidth + 1)'(MaxSnoops))
  else $error("ak_snoop_engine: more than %0d snoops held", MaxSnoops);

  sent_events_kept :
  assert property (@(posedge clk) disable iff (!rst_n) sent_backlog != '1)
  else $error("ak_snoop_engine: snoop sent events backlog full");

  // HANDSHAKES
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ))
  else $error("ak_snoop_engine: snoop request changed before it was taken");

  request_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> (req.hosts & BuildHosts) != '0 && (req.hosts & ~BuildHosts) == '0)
  else $error("ak_snoop_engine: snoop request without a host of the build");

  setinv_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      setinv_valid && !setinv_ready |=> setinv_valid && $stable(
      setinv_req
  ))
  else $error("ak_snoop_engine: set invalidation changed before it was taken");

  setinv_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
      setinv_valid |-> (setinv_req.hosts & BuildHosts) != '0 &&
      (setinv_req.hosts & ~BuildHosts) == '0)
  else $error("ak_snoop_engine: set invalidation without a host of the build");

  landing_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_valid && !land_ready |=> land_valid && $stable(
      land_entry
  ))
  else $error("ak_snoop_engine: landing request withdrawn before the grant");

  line_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_valid && !lbuf_ready |=> lbuf_valid && $stable(
      lbuf_entry
  ) && $stable(
      lbuf_data
  ))
  else $error("ak_snoop_engine: line write changed before the buffer took it");

  report_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      elog_valid && !elog_ready |=> elog_valid && $stable(
      elog_entry
  ))
  else $error("ak_snoop_engine: error report changed before the log took it");

  report_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      elog_valid |-> elog_entry.addr == '0 && 32'(elog_entry.source) < HOSTS &&
      elog_entry.class_id inside {ElogSnoopTag, ElogSnoopState, ElogSnoopTimeout, ElogSnoopLate})
  else $error("ak_snoop_engine: malformed error report");

  // ONE DONE PER REQUEST
  one_snoop_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> !pending_q[req.entry])
  else $error("ak_snoop_engine: entry %0d snooped again before its done", req.entry);

  done_for_request :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> pending_q[done.entry])
  else $error("ak_snoop_engine: done for entry %0d, which has no snoop", done.entry);

  one_set_invalidation_per_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      setinv_fire |-> !setinv_pending_q[setinv_req.id])
  else $error("ak_snoop_engine: second set invalidation accepted for id %0d", setinv_req.id);

  setinv_done_for_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      setinv_done_valid |-> setinv_pending_q[setinv_done_id])
  else $error("ak_snoop_engine: set invalidation %0d done without a request", setinv_done_id);

  // The set was drained before its INV_SET and is refused while locked, so
  // a host that has answered has no snoop left in it.
  answered_set_has_no_live_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) wb_check_set_answered |-> !wb_check_live)
  else $error("ak_snoop_engine: writeback check answered and live for one set");

  setinv_side_by_side :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(setinv_pending_q) > 1);

  // LANDINGS
  landing_for_request :
  assert property (@(posedge clk) disable iff (!rst_n) land_valid |-> pending_q[land_entry])
  else $error("ak_snoop_engine: landing asked for entry %0d, which has no snoop", land_entry);

  write_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) lbuf_valid |-> granted_q[lbuf_entry])
  else $error("ak_snoop_engine: line written into entry %0d without a landing grant", lbuf_entry);

  dirty_done_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done.dirty |-> written_q[done.entry])
  else $error("ak_snoop_engine: dirty done for entry %0d without a line written", done.entry);

  // RESPONSE IN THE TIMEOUT CHECK
  // A response that arrives while its slot is compared is forwarded into the
  // expiry registers, so the timeout it would have caused is dropped.
  logic arrival_on_check;
  logic arrival_on_check_q;

  always_comb begin
    arrival_on_check = 1'b0;
    for (int host = 0; host < HOSTS; host++) begin
      arrival_on_check = arrival_on_check || (arrival_hit[host] && arrival_slot[host] == check_slot);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_on_check_q <= 1'b0;
    end else begin
      arrival_on_check_q <= arrival_on_check && running[check_slot] && !check_held;
    end
  end

  arrival_stops_expiry :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_on_check_q |-> !expired_live)
  else $error("ak_snoop_engine: a response that arrived during its timeout check timed out");

  arrival_in_timeout_check :
  cover property (@(posedge clk) disable iff (!rst_n)
      arrival_on_check_q && expired_valid && !check_live);

  // QUARANTINE AND REGRANTS
  // The newest timeout of a host stays in the writeback check until a late
  // answer frees its tag, an exclusive grant covers it or the host times out
  // again. A line granted exclusively passes the check until the host's next
  // timeout.
  logic [HOSTS-1:0]                                           newest_q;
  logic [HOSTS-1:0][    SnoopTagWidth-1:0]                    newest_tag_q;
  logic [HOSTS-1:0]                                           newest_set_q;
  logic [HOSTS-1:0][    LineAddrWidth-1:0]                    newest_line_q;
  logic [HOSTS-1:0]                                           newest_granted;
  logic [HOSTS-1:0][FilterResultPorts-1:0]                    regrant_q;
  logic [HOSTS-1:0][FilterResultPorts-1:0][LineAddrWidth-1:0] regrant_line_q;

  function automatic logic covers(logic set_wide, logic [LineAddrWidth-1:0] held_line,
                                  logic [LineAddrWidth-1:0] line);
    return held_line[SET_BITS-1:0] == line[SET_BITS-1:0] &&
        (set_wide || held_line[LineAddrWidth-1:SET_BITS] == line[LineAddrWidth-1:SET_BITS]);
  endfunction

  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      newest_granted[host] = 1'b0;
      for (int port = 0; port < FilterResultPorts; port++) begin
        newest_granted[host] = newest_granted[host] ||
            (grant_valid[host][port] &&
             covers(newest_set_q[host], newest_line_q[host], grant_line[port]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      newest_q  <= '0;
      regrant_q <= '0;
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        if (newest_granted[host] ||
            (tag_free[host] && free_late && free_tag == newest_tag_q[host])) begin
          newest_q[host] <= 1'b0;
        end
        for (int port = 0; port < FilterResultPorts; port++) begin
          if (grant_valid[host][port]) begin
            regrant_q[host][port]      <= 1'b1;
            regrant_line_q[host][port] <= grant_line[port];
          end
        end
        if (tag_timeout[host]) begin
          newest_q[host]      <= quarantine_bound != '0;
          newest_tag_q[host]  <= timeout_tag;
          newest_set_q[host]  <= timeout_set;
          newest_line_q[host] <= timeout_line;
          regrant_q[host]     <= '0;
        end
      end
    end
  end

  for (genvar host = 0; host < HOSTS; host++) begin : g_regrant
    timed_out_line_quarantined :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_check_valid && wb_check_host[host] && newest_q[host] &&
        covers(
        newest_set_q[host], newest_line_q[host], wb_check_line
    ) |-> wb_quarantined[host])
    else $error("ak_snoop_engine: writeback of host %0d passes its newest timeout", host);

    for (genvar port = 0; port < FilterResultPorts; port++) begin : g_port
      regranted_line_passes :
      assert property (@(posedge clk) disable iff (!rst_n)
          wb_check_valid && wb_check_host[host] && regrant_q[host][port] &&
          wb_check_line == regrant_line_q[host][port] |-> !wb_quarantined[host])
      else
        $error("ak_snoop_engine: writeback of host %0d quarantined after an exclusive grant", host);
    end

    regrant_of_timed_out_line :
    cover property (@(posedge clk) disable iff (!rst_n) newest_q[host] && newest_granted[host]);
  end

  // TAGLESS SLOTS
  // A slot taken while its host had no tag to give is resolved as timed out
  // at its next check, quarantines nothing, and is done within 128 cycles of
  // the take. The age counts from the cycle after the take.
  localparam int unsigned TaglessBound = 128;

  logic [MaxSnoops-1:0][AgeWidth-1:0] tagless_age_q;
  logic                               resolve_tagless;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tagless_age_q <= '0;
    end else begin
      for (int slot = 0; slot < MaxSnoops; slot++) begin
        if (slot_state[slot] != SlotTagless) begin
          tagless_age_q[slot] <= '0;
        end else if (tagless_age_q[slot] != '1) begin
          tagless_age_q[slot] <= tagless_age_q[slot] + 1'b1;
        end
      end
    end
  end

  assign resolve_tagless = resolve_valid && slot_state[resolve_slot] == SlotTagless;

  for (genvar slot = 0; slot < MaxSnoops; slot++) begin : g_tagless
    tagless_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_state[slot] == SlotTagless |-> tagless_age_q[slot] < AgeWidth'(TaglessBound))
    else
      $error(
          "ak_snoop_engine: tagless slot %0d unresolved %0d cycles after its take",
          slot,
          TaglessBound
      );
  end

  tagless_times_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolve_tagless |-> timeout_fire && tag_timeout == '0)
  else
    $error("ak_snoop_engine: tagless slot %0d resolved other than by a bare timeout", resolve_slot);

  no_grant_left :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !granted_q[done.entry])
  else $error("ak_snoop_engine: done for entry %0d with a granted landing unwritten", done.entry);

endmodule
