// Back-invalidate engine: snoop slots, tags, timeouts, response matching and dirty landings.
module ak_snoop_engine
  import ak_pkg::*, ak_snoop_pkg::*;
#(
    parameter int unsigned HOSTS       = 2,
    parameter int unsigned FILTER_SETS = 4096,
    parameter int unsigned WAIT_DEPTH  = 4      // requests waiting per set of targets
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,    // windows, snoop timeout, quarantine and containment only
    /* verilator lint_on UNUSEDSIGNAL */

    ak_snoop_if.engine   snoop,
    ak_setinv_if.engine  setinv,
    ak_birsp_if.engine   birsp0,
    ak_birsp_if.engine   birsp1,
    ak_bisnp_if.engine   bisnp0,
    ak_bisnp_if.engine   bisnp1,
    ak_lbuf_wr_if.client lbuf_wr,
    ak_elog_if.src       elog,

    output logic snoop_sent,
    output logic snoop_timeout
);

  localparam int unsigned SlotsPerHost = MaxSnoops / HOSTS;
  localparam int unsigned QuarantineDepth = MaxSnoops / HOSTS;
  localparam int unsigned QuarantineIndexWidth = $clog2(QuarantineDepth);
  localparam int unsigned SetBits = $clog2(FILTER_SETS);
  localparam int unsigned HostWidth = 1;
  localparam int unsigned BacklogWidth = 8;
  localparam int unsigned ElogDepth = 4;
  localparam int unsigned ArrivalWidth = 2;

  if (HOSTS < 1 || HOSTS > NumHosts) begin : g_bad_hosts
    $error("ak_snoop_engine: HOSTS must be 1 or 2");
  end
  if (SetBits < FilterBankWidth || SetBits > FilterSetWidthMax ||
      FILTER_SETS != (1 << SetBits)) begin : g_bad_sets
    $error("ak_snoop_engine: FILTER_SETS must be a power of two from 8 to 4096");
  end

  function automatic logic [HostWidth-1:0] host_of(logic [SnoopSlotWidth-1:0] slot);
    return (HOSTS == 2) ? slot[SnoopSlotWidth-1] : 1'b0;
  endfunction

  // HOST PORTS
  logic   [HOSTS-1:0]                    rsp_valid;
  logic   [HOSTS-1:0]                    rsp_ready;
  birsp_t [HOSTS-1:0]                    rsp;
  logic   [HOSTS-1:0]                    snp_valid;
  logic   [HOSTS-1:0]                    snp_ready;
  bisnp_t [HOSTS-1:0]                    snp;
  logic   [HOSTS-1:0]                    snp_sent;
  logic   [HOSTS-1:0]                    arrived;
  logic   [HOSTS-1:0][SnoopTagWidth-1:0] arrived_tag;

  assign rsp_valid[0]   = birsp0.valid;
  assign rsp[0]         = birsp0.rsp;
  assign birsp0.ready   = rsp_ready[0];
  assign bisnp0.valid   = snp_valid[0];
  assign bisnp0.snp     = snp[0];
  assign snp_ready[0]   = bisnp0.ready;
  assign snp_sent[0]    = bisnp0.sent;
  assign arrived[0]     = birsp0.arrived;
  assign arrived_tag[0] = birsp0.arrived_tag;

  if (HOSTS == 2) begin : g_host1
    assign rsp_valid[HOSTS-1]   = birsp1.valid;
    assign rsp[HOSTS-1]         = birsp1.rsp;
    assign birsp1.ready         = rsp_ready[HOSTS-1];
    assign bisnp1.valid         = snp_valid[HOSTS-1];
    assign bisnp1.snp           = snp[HOSTS-1];
    assign snp_ready[HOSTS-1]   = bisnp1.ready;
    assign snp_sent[HOSTS-1]    = bisnp1.sent;
    assign arrived[HOSTS-1]     = birsp1.arrived;
    assign arrived_tag[HOSTS-1] = birsp1.arrived_tag;
  end else begin : g_no_host1
    assign birsp1.ready = 1'b0;
    assign bisnp1.valid = 1'b0;
    assign bisnp1.snp   = '0;
  end

  // STATE
  // Every slot belongs to one host for good: slots 0 to 31 to host 0 and 32
  // to 63 to host 1 in the 2H build, which is the cap of 32 per host.
  slot_state_e [MaxSnoops-1:0] slot_state_q;
  logic [MaxSnoops-1:0] slot_set_q;  // INV_SET, line holds the set
  logic [MaxSnoops-1:0][LineAddrWidth-1:0] slot_line_q;
  logic [MaxSnoops-1:0][SnoopTagWidth-1:0] slot_tag_q;
  logic [MaxSnoops-1:0][EntryWidth-1:0] slot_entry_q;
  logic [MaxSnoops-1:0] slot_may_dirty_q;  // host is the exclusive holder
  logic [MaxSnoops-1:0] slot_land_q;
  logic [MaxSnoops-1:0] slot_pair_q;  // the request has a slot at the other host
  logic [MaxSnoops-1:0][SnoopSlotWidth-1:0] slot_partner_q;

  // Outcome of the request so far, written into the slot still open
  logic [MaxSnoops-1:0] slot_partner_done_q;
  logic [MaxSnoops-1:0] slot_dirty_q;
  logic [MaxSnoops-1:0] slot_poison_q;
  logic [MaxSnoops-1:0] slot_timed_out_q;

  // Responses taken on the host port and not yet judged here. Ingress can
  // hold them behind the host's writebacks, and the timer stays stopped.
  logic [MaxSnoops-1:0][ArrivalWidth-1:0] slot_arrived_q;

  logic setinv_active_q;
  logic [HOSTS-1:0] setinv_hosts_q;
  logic [HOSTS-1:0] setinv_pending_q;
  logic [HOSTS-1:0] setinv_timed_out_q;
  logic [HOSTS-1:0][SnoopSlotWidth-1:0] setinv_slot_q;

  // FREE SLOTS AND TAGS
  logic [HOSTS-1:0] slot_offer_valid;
  logic [HOSTS-1:0][SnoopSlotWidth-1:0] slot_offer;
  logic [HOSTS-1:0] slot_give_valid;
  logic [HOSTS-1:0][SnoopSlotWidth-1:0] slot_give;
  logic [HOSTS-1:0] tag_offer_valid;
  logic [HOSTS-1:0][SnoopTagWidth-1:0] tag_offer;
  logic [HOSTS-1:0] host_room;

  // ACCEPTANCE
  snoop_req_t take_req;
  logic [HOSTS-1:0] setinv_targets;
  logic snoop_accept;
  logic setinv_accept;
  logic [HOSTS-1:0] accept_targets;
  logic [LineAddrWidth-1:0] accept_line;
  logic [SnoopSlotWidth-1:0] accept_first;
  logic [SnoopSlotWidth-1:0] accept_last;
  logic accept_pair;
  logic [MaxSnoops-1:0] slot_alloc;

  // ISSUE
  logic [HOSTS-1:0] issued_valid;
  logic [HOSTS-1:0][SnoopSlotWidth-1:0] issued_slot;
  logic [HOSTS-1:0] sent_valid;
  logic [HOSTS-1:0][SnoopSlotWidth-1:0] sent_slot;
  logic [HOSTS-1:0] issue_overflow;
  logic [HOSTS-1:0] sent_unknown;

  // RESPONSES
  logic [HOSTS-1:0] rsp_grant;
  logic [HostWidth-1:0] rsp_index;
  logic capture;
  tag_entry_t [HOSTS-1:0] lookup_entry;
  logic [HOSTS-1:0] held_still;

  logic r1_valid_q;
  logic [HostWidth-1:0] r1_host_q;
  logic [SnoopTagWidth-1:0] r1_tag_q;
  logic [RspStateWidth-1:0] r1_state_q;
  logic [LineWidth-1:0] r1_data_q;
  logic r1_poison_q;
  tag_entry_t r1_entry_q;
  logic r1_granted_q;
  logic r1_written_q;

  logic [SnoopSlotWidth-1:0] r1_slot;
  logic r1_dirty;
  rsp_class_e r1_class;
  logic r1_land;
  logic r1_resolve;

  // ARRIVALS
  logic [HOSTS-1:0] arrived_q;
  logic [HOSTS-1:0][SnoopTagWidth-1:0] arrived_tag_q;
  tag_entry_t [HOSTS-1:0] arrival_entry;
  logic [HOSTS-1:0] arrival_hit;
  logic [HOSTS-1:0][SnoopSlotWidth-1:0] arrival_slot;
  logic rejected;
  logic [HOSTS-1:0] tag_free;
  logic [HOSTS-1:0] tag_timeout;

  // TIMEOUTS
  logic [MaxSnoops-1:0] running;
  logic [SnoopSlotWidth-1:0] read_slot;
  logic expired_valid;
  logic [SnoopSlotWidth-1:0] expired_slot;
  logic [HostWidth-1:0] expired_host;
  logic expired_live;
  logic expired_answered;
  logic r1_blocks;
  logic timeout_fire;
  logic timeout_wait;

  // Expired slot, read in the cycle the timer compares it
  logic check_stops;
  logic check_noted;
  logic held_stops;
  logic check_live_q;
  logic [SnoopTagWidth-1:0] check_tag_q;
  logic check_set_q;
  logic [LineAddrWidth-1:0] check_line_q;
  logic [EntryWidth-1:0] check_entry_q;
  logic check_pair_q;
  logic [SnoopSlotWidth-1:0] check_partner_q;
  logic check_partner_done_q;
  logic check_dirty_q;
  logic check_poison_q;
  logic check_timed_out_q;

  // RESOLUTION
  logic resolve_valid;
  logic [SnoopSlotWidth-1:0] resolve_slot;
  logic [HostWidth-1:0] resolve_host;
  logic resolve_landed;
  logic resolve_set;
  logic resolve_pair;
  logic [SnoopSlotWidth-1:0] resolve_partner;
  logic resolve_partner_done;
  logic [EntryWidth-1:0] resolve_entry;
  logic request_complete;
  logic outcome_dirty;
  logic outcome_poison;
  logic outcome_timed_out;
  logic [HOSTS-1:0] setinv_left;
  logic [HOSTS-1:0] setinv_timed_out;
  logic inv_finish;
  logic setinv_finish;
  logic partner_note;
  logic [MaxSnoops-1:0] slot_release;

  // OUTPUTS
  logic done_valid_q;
  snoop_done_t done_q;
  logic setinv_done_valid_q;
  logic [HOSTS-1:0] setinv_done_timed_out_q;
  logic log_push;
  logic log_push_ready;
  elog_entry_t log_entry;
  logic log_lost_q;
  logic snoop_timeout_q;
  logic snoop_sent_q;
  logic [BacklogWidth-1:0] sent_backlog_q;
  logic [BacklogWidth-1:0] sent_total;
  logic [MaxSnoops-1:0] wb_slot_hit;
  logic [HOSTS-1:0] wb_quarantined;

  // PER HOST
  for (genvar host = 0; host < HOSTS; host++) begin : g_host
    ak_snoop_free_list #(
        .DEPTH(SlotsPerHost),
        .WIDTH(SnoopSlotWidth),
        .FIRST(host * SlotsPerHost)
    ) u_slots (
        .clk        (clk),
        .rst_n      (rst_n),
        .offer_valid(slot_offer_valid[host]),
        .offer      (slot_offer[host]),
        .take       (accept_targets[host]),
        .give_valid (slot_give_valid[host]),
        .give       (slot_give[host]),
        /* verilator lint_off PINCONNECTEMPTY */
        .count      ()                         // the offer tells empty
        /* verilator lint_on PINCONNECTEMPTY */
    );

    ak_snoop_host_tags #(
        .QUARANTINE_DEPTH(QuarantineDepth),
        .SET_BITS        (SetBits)
    ) u_tags (
        .clk              (clk),
        .rst_n            (rst_n),
        .quarantine_bound (cfg.quarantine_bound),
        .contained        (cfg.contained[host]),
        .offer_valid      (tag_offer_valid[host]),
        .offer_tag        (tag_offer[host]),
        .take             (accept_targets[host]),
        .take_slot        (slot_offer[host]),
        .lookup_tag       (rsp[host].tag),
        .lookup_entry     (lookup_entry[host]),
        .arrival_tag      (arrived_tag_q[host]),
        .arrival_entry    (arrival_entry[host]),
        .held_index       (r1_entry_q.index[QuarantineIndexWidth-1:0]),
        .held_tag         (r1_tag_q),
        .held_still       (held_still[host]),
        .free_valid       (tag_free[host]),
        .free_tag         (r1_tag_q),
        .free_late        (r1_class == RspLate),
        .free_index       (r1_entry_q.index[QuarantineIndexWidth-1:0]),
        .timeout_valid    (tag_timeout[host]),
        .timeout_tag      (check_tag_q),
        .timeout_set      (check_set_q),
        .timeout_line     (check_line_q),
        .check_line       (snoop.wb_check_line),
        .check_quarantined(wb_quarantined[host])
    );

    ak_snoop_issue #(
        .DEPTH     (SlotsPerHost),
        .USE_SHARED(HOSTS == 2)
    ) u_issue (
        .clk           (clk),
        .rst_n         (rst_n),
        .private_window(cfg.private_window[host]),
        .shared_window (cfg.shared_window[0]),
        .accept_valid  (accept_targets[host]),
        .accept_slot   (slot_offer[host]),
        .accept_tag    (tag_offer[host]),
        .accept_set    (setinv_accept),
        .accept_line   (accept_line),
        .bisnp_valid   (snp_valid[host]),
        .bisnp_ready   (snp_ready[host]),
        .bisnp_snp     (snp[host]),
        .bisnp_sent    (snp_sent[host]),
        .issued_valid  (issued_valid[host]),
        .issued_slot   (issued_slot[host]),
        .sent_valid    (sent_valid[host]),
        .sent_slot     (sent_slot[host]),
        .queue_overflow(issue_overflow[host]),
        .sent_unknown  (sent_unknown[host])
    );
  end

  assign host_room = slot_offer_valid & tag_offer_valid;

  // REQUEST QUEUES
  // Requests wait in one queue per set of targets (host 0, host 1, both), so
  // a host without a free slot or tag holds up only the requests that
  // include it.
  ak_snoop_requests #(
      .HOSTS(HOSTS),
      .DEPTH(WAIT_DEPTH)
  ) u_requests (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (snoop.req_valid),
      .req_ready (snoop.req_ready),
      .req       (snoop.req),
      .host_room (host_room),
      .hold      (setinv_accept),
      .take_valid(snoop_accept),
      .take_req  (take_req)
  );

  // ACCEPTANCE
  // A set invalidation goes first. It is rare and holds a set locked.
  assign setinv_targets = setinv.req.hosts[HOSTS-1:0];
  assign setinv.req_ready = !setinv_active_q && (setinv_targets & ~host_room) == '0;
  assign setinv_accept = setinv.req_valid && setinv.req_ready;

  always_comb begin
    accept_targets = '0;
    accept_line    = take_req.line;
    if (setinv_accept) begin
      accept_targets = setinv_targets;
      accept_line    = LineAddrWidth'(setinv.req.set[SetBits-1:0]);
    end else if (snoop_accept) begin
      accept_targets = take_req.hosts[HOSTS-1:0];
    end
  end

  assign accept_first = slot_offer[0];
  assign accept_last  = slot_offer[HOSTS-1];
  assign accept_pair  = &accept_targets && (HOSTS == 2);

  always_comb begin
    slot_alloc = '0;
    for (int host = 0; host < HOSTS; host++) begin
      if (accept_targets[host]) begin
        slot_alloc[slot_offer[host]] = 1'b1;
      end
    end
  end

  // RESPONSE CAPTURE
  if (HOSTS == 2) begin : g_rsp_arb
    ak_rr_arb #(
        .NUM_REQ(HOSTS)
    ) u_rsp_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (rsp_valid),
        .advance    (capture),
        .grant      (rsp_grant),
        .grant_index(rsp_index)
    );
  end else begin : g_rsp_one
    assign rsp_grant = rsp_valid;
    assign rsp_index = '0;
  end

  // No response is taken in a cycle with a timeout to judge. The tag table
  // then changes only through the response stage itself, and a timeout that
  // waits for the stage to empty is taken in the next cycle.
  assign rsp_ready = rsp_grant & {HOSTS{(!r1_valid_q || r1_resolve) && !expired_valid}};
  assign capture   = (rsp_valid & rsp_ready) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_q   <= 1'b0;
      r1_granted_q <= 1'b0;
      r1_written_q <= 1'b0;
    end else if (capture) begin
      r1_valid_q   <= 1'b1;
      r1_granted_q <= 1'b0;
      r1_written_q <= 1'b0;
    end else if (r1_resolve) begin
      r1_valid_q   <= 1'b0;
      r1_granted_q <= 1'b0;
      r1_written_q <= 1'b0;
    end else begin
      if (snoop.land_valid && snoop.land_ready) begin
        r1_granted_q <= 1'b1;
      end
      if (lbuf_wr.valid && lbuf_wr.ready) begin
        r1_written_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      r1_host_q   <= rsp_index;
      r1_tag_q    <= rsp[rsp_index].tag;
      r1_state_q  <= rsp[rsp_index].state;
      r1_data_q   <= rsp[rsp_index].data;
      r1_poison_q <= rsp[rsp_index].poison;
      r1_entry_q  <= lookup_entry[rsp_index];
    end
  end

  // RESPONSE CHECKS
  // The entry was read in the cycle the response was taken, before that
  // cycle's writes. A tag freed or released since then no longer finds its
  // slot on the link or its quarantine entry. Only a matching response waits
  // in the stage, and nothing but the stage itself changes its tag.
  assign r1_slot  = r1_entry_q.index;
  assign r1_dirty = r1_state_q == RspStateWidth'(SnpRspDirty);

  always_comb begin
    r1_class = RspUnknown;
    if (r1_entry_q.state == TagQuarantined && held_still[r1_host_q]) begin
      r1_class = RspLate;
    end else if (r1_entry_q.state == TagBusy && slot_state_q[r1_slot] == SlotSent &&
                 slot_tag_q[r1_slot] == r1_tag_q) begin
      if (r1_state_q[1]) begin
        r1_class = RspBadState;
      end else if (r1_dirty && (slot_set_q[r1_slot] || !slot_may_dirty_q[r1_slot])) begin
        r1_class = RspBadState;
      end else begin
        r1_class = RspMatch;
      end
    end
  end

  // DIRTY LANDING
  // The response waits here, and the channel stays held, until the tracker
  // grants the landing and the line is written into the slot.
  assign r1_land          = r1_valid_q && r1_class == RspMatch && r1_dirty && slot_land_q[r1_slot];
  assign snoop.land_valid = r1_land && !r1_granted_q;
  assign snoop.land_entry = slot_entry_q[r1_slot];
  assign lbuf_wr.valid    = r1_land && r1_granted_q && !r1_written_q;
  assign lbuf_wr.entry    = slot_entry_q[r1_slot];
  assign lbuf_wr.data     = r1_data_q;

  assign r1_resolve       = r1_valid_q && (!r1_land || r1_written_q) && !timeout_fire;

  // ARRIVALS
  // An arrival counts for the snoop on the link that holds its tag. A
  // malformed response leaves its snoop outstanding, so judging it starts
  // the timer again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived_q <= '0;
    end else begin
      arrived_q <= arrived;
    end
  end

  always_ff @(posedge clk) begin
    arrived_tag_q <= arrived_tag;
  end

  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      arrival_slot[host] = arrival_entry[host].index;
      arrival_hit[host]  = arrived_q[host] && arrival_entry[host].state == TagBusy &&
          slot_state_q[arrival_slot[host]] == SlotSent &&
          slot_tag_q[arrival_slot[host]] == arrived_tag_q[host];
    end
  end

  assign rejected = r1_resolve && r1_class == RspBadState;

  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      tag_free[host] = r1_resolve && r1_host_q == HostWidth'(host) &&
          (r1_class == RspMatch || r1_class == RspLate);
      tag_timeout[host] = timeout_fire && expired_host == HostWidth'(host);
    end
  end

  // TIMEOUTS
  always_comb begin
    for (int slot = 0; slot < MaxSnoops; slot++) begin
      running[slot] = slot_state_q[slot] == SlotSent && slot_arrived_q[slot] == '0;
    end
  end

  ak_snoop_timer #(
      .HOSTS(HOSTS)
  ) u_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .timeout      (cfg.snoop_timeout),
      .sent_valid   (sent_valid),
      .sent_slot    (sent_slot),
      .running      (running),
      .hold         (timeout_wait),
      .read_slot    (read_slot),
      .expired_valid(expired_valid),
      .expired_slot (expired_slot)
  );

  // EXPIRY READ
  // The slot under compare in the timer is read here into registers, so a
  // timeout reads no slot through the expired slot number. The timer only
  // flags a slot on the link with no arrival. In that cycle such a slot
  // changes only by an arrival, a matching response or the resolution of its
  // partner, and these are forwarded. A held check keeps its registers, and
  // only an arrival can reach the slot then, because nothing is resolved.
  always_comb begin
    check_stops = r1_valid_q && r1_class == RspMatch && r1_slot == read_slot;
    held_stops  = 1'b0;
    for (int host = 0; host < HOSTS; host++) begin
      check_stops = check_stops || (arrival_hit[host] && arrival_slot[host] == read_slot);
      held_stops  = held_stops || (arrival_hit[host] && arrival_slot[host] == expired_slot);
    end
  end

  assign check_noted = partner_note && resolve_partner == read_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_live_q         <= 1'b0;
      check_partner_done_q <= 1'b0;
      check_dirty_q        <= 1'b0;
      check_poison_q       <= 1'b0;
      check_timed_out_q    <= 1'b0;
    end else if (!timeout_wait) begin
      check_live_q         <= !check_stops;
      check_partner_done_q <= check_noted || slot_partner_done_q[read_slot];
      check_dirty_q        <= check_noted ? outcome_dirty : slot_dirty_q[read_slot];
      check_poison_q       <= check_noted ? outcome_poison : slot_poison_q[read_slot];
      check_timed_out_q    <= check_noted ? outcome_timed_out : slot_timed_out_q[read_slot];
    end else if (held_stops) begin
      check_live_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!timeout_wait) begin
      check_tag_q     <= slot_tag_q[read_slot];
      check_set_q     <= slot_set_q[read_slot];
      check_line_q    <= slot_line_q[read_slot];
      check_entry_q   <= slot_entry_q[read_slot];
      check_pair_q    <= slot_pair_q[read_slot];
      check_partner_q <= slot_partner_q[read_slot];
    end
  end

  // A response that has arrived, or waits in the stage as a match, stops the
  // timer. Any other response in the stage is resolved first, so that it is
  // judged against the tag as it was when it was taken.
  assign expired_host = host_of(expired_slot);
  assign expired_live = expired_valid && check_live_q &&
      !(arrived_q[expired_host] && arrived_tag_q[expired_host] == check_tag_q);
  assign expired_answered = r1_valid_q && r1_class == RspMatch && r1_slot == expired_slot;
  assign r1_blocks = r1_valid_q && r1_class != RspMatch;
  assign timeout_fire = expired_live && !expired_answered && !r1_blocks;
  assign timeout_wait = expired_live && !expired_answered && r1_blocks;

  // RESOLUTION
  // One target is resolved a cycle, by a timeout or by a matching response.
  // The timeout takes its slot from the expiry registers, and the response
  // from the slot table, so the choice between them selects values only.
  assign resolve_valid = timeout_fire || (r1_resolve && r1_class == RspMatch);
  assign resolve_slot = timeout_fire ? expired_slot : r1_slot;
  assign resolve_host = host_of(resolve_slot);
  assign resolve_landed = !timeout_fire && r1_land;

  assign resolve_set = timeout_fire ? check_set_q : slot_set_q[r1_slot];
  assign resolve_pair = timeout_fire ? check_pair_q : slot_pair_q[r1_slot];
  assign resolve_partner = timeout_fire ? check_partner_q : slot_partner_q[r1_slot];
  assign resolve_partner_done = timeout_fire ? check_partner_done_q : slot_partner_done_q[r1_slot];
  assign resolve_entry = timeout_fire ? check_entry_q : slot_entry_q[r1_slot];

  assign request_complete = !resolve_pair || resolve_partner_done;
  assign outcome_dirty = timeout_fire ? check_dirty_q : (slot_dirty_q[r1_slot] || resolve_landed);
  assign outcome_poison = timeout_fire ? check_poison_q :
      (slot_poison_q[r1_slot] || (resolve_landed && r1_poison_q));
  assign outcome_timed_out = timeout_fire || slot_timed_out_q[r1_slot];

  assign setinv_left = setinv_pending_q & ~(HOSTS'(1) << resolve_host);
  assign setinv_timed_out = setinv_timed_out_q | ({HOSTS{timeout_fire}} & (HOSTS'(1) << resolve_host));

  assign inv_finish = resolve_valid && !resolve_set && request_complete;
  assign setinv_finish = resolve_valid && resolve_set && setinv_left == '0;
  assign partner_note = resolve_valid && !resolve_set && !request_complete;

  always_comb begin
    slot_release    = '0;
    slot_give_valid = '0;
    slot_give       = '0;
    if (inv_finish) begin
      slot_release[resolve_slot]    = 1'b1;
      slot_give_valid[resolve_host] = 1'b1;
      slot_give[resolve_host]       = resolve_slot;
      if (resolve_pair) begin
        slot_release[resolve_partner]             = 1'b1;
        slot_give_valid[host_of(resolve_partner)] = 1'b1;
        slot_give[host_of(resolve_partner)]       = resolve_partner;
      end
    end
    if (setinv_finish) begin
      for (int host = 0; host < HOSTS; host++) begin
        if (setinv_hosts_q[host]) begin
          slot_release[setinv_slot_q[host]] = 1'b1;
          slot_give_valid[host]             = 1'b1;
          slot_give[host]                   = setinv_slot_q[host];
        end
      end
    end
  end

  // SLOT TABLE
  for (genvar slot = 0; slot < MaxSnoops; slot++) begin : g_slot
    localparam int unsigned SlotHost = (HOSTS == 2) ? slot / SlotsPerHost : 0;

    logic issued_here;
    logic sent_here;
    logic arrived_here;
    logic rejected_here;

    assign issued_here = issued_valid[SlotHost] && issued_slot[SlotHost] == SnoopSlotWidth'(slot);
    assign sent_here = sent_valid[SlotHost] && sent_slot[SlotHost] == SnoopSlotWidth'(slot);
    assign arrived_here = arrival_hit[SlotHost] && arrival_slot[SlotHost] == SnoopSlotWidth'(slot);
    assign rejected_here = rejected && r1_slot == SnoopSlotWidth'(slot);

    // The count saturates, so a host that floods one tag cannot wrap it.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_arrived_q[slot] <= '0;
      end else if (slot_alloc[slot]) begin
        slot_arrived_q[slot] <= '0;
      end else if (arrived_here && !rejected_here && slot_arrived_q[slot] != '1) begin
        slot_arrived_q[slot] <= slot_arrived_q[slot] + 1'b1;
      end else if (rejected_here && !arrived_here && slot_arrived_q[slot] != '0) begin
        slot_arrived_q[slot] <= slot_arrived_q[slot] - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_state_q[slot] <= SlotFree;
      end else if (slot_alloc[slot]) begin
        slot_state_q[slot] <= SlotQueued;
      end else if (slot_release[slot]) begin
        slot_state_q[slot] <= SlotFree;
      end else if (resolve_valid && resolve_slot == SnoopSlotWidth'(slot)) begin
        slot_state_q[slot] <= SlotDone;
      end else if (sent_here) begin
        slot_state_q[slot] <= SlotSent;
      end else if (issued_here) begin
        slot_state_q[slot] <= SlotIssued;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_pair_q[slot]         <= 1'b0;
        slot_partner_done_q[slot] <= 1'b0;
        slot_dirty_q[slot]        <= 1'b0;
        slot_poison_q[slot]       <= 1'b0;
        slot_timed_out_q[slot]    <= 1'b0;
      end else if (slot_alloc[slot]) begin
        slot_pair_q[slot]         <= accept_pair;
        slot_partner_done_q[slot] <= 1'b0;
        slot_dirty_q[slot]        <= 1'b0;
        slot_poison_q[slot]       <= 1'b0;
        slot_timed_out_q[slot]    <= 1'b0;
      end else if (partner_note && resolve_partner == SnoopSlotWidth'(slot)) begin
        slot_partner_done_q[slot] <= 1'b1;
        slot_dirty_q[slot]        <= outcome_dirty;
        slot_poison_q[slot]       <= outcome_poison;
        slot_timed_out_q[slot]    <= outcome_timed_out;
      end
    end

    always_ff @(posedge clk) begin
      if (slot_alloc[slot]) begin
        slot_set_q[slot]       <= setinv_accept;
        slot_line_q[slot]      <= accept_line;
        slot_tag_q[slot]       <= tag_offer[SlotHost];
        slot_entry_q[slot]     <= take_req.entry;
        slot_may_dirty_q[slot] <= take_req.excl_hosts[SlotHost] && !setinv_accept;
        slot_land_q[slot]      <= take_req.land_dirty;
        slot_partner_q[slot]   <= (SlotHost == 0) ? accept_last : accept_first;
      end
    end
  end

  // SET INVALIDATION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setinv_active_q    <= 1'b0;
      setinv_hosts_q     <= '0;
      setinv_pending_q   <= '0;
      setinv_timed_out_q <= '0;
    end else if (setinv_accept) begin
      setinv_active_q    <= 1'b1;
      setinv_hosts_q     <= setinv_targets;
      setinv_pending_q   <= setinv_targets;
      setinv_timed_out_q <= '0;
    end else if (resolve_valid && resolve_set) begin
      setinv_active_q    <= !setinv_finish;
      setinv_pending_q   <= setinv_left;
      setinv_timed_out_q <= setinv_timed_out;
    end
  end

  always_ff @(posedge clk) begin
    for (int host = 0; host < HOSTS; host++) begin
      if (setinv_accept) begin
        setinv_slot_q[host] <= slot_offer[host];
      end
    end
  end

  // DONE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q            <= 1'b0;
      setinv_done_valid_q     <= 1'b0;
      setinv_done_timed_out_q <= '0;
    end else begin
      done_valid_q        <= inv_finish;
      setinv_done_valid_q <= setinv_finish;
      if (setinv_finish) begin
        setinv_done_timed_out_q <= setinv_timed_out;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (inv_finish) begin
      done_q <= '{
          entry: resolve_entry,
          dirty: outcome_dirty,
          poison: outcome_poison,
          timed_out: outcome_timed_out
      };
    end
  end

  assign snoop.done_valid      = done_valid_q;
  assign snoop.done            = done_q;
  assign setinv.done_valid     = setinv_done_valid_q;
  assign setinv.done_timed_out = NumHosts'(setinv_done_timed_out_q);

  // ERROR LOG
  always_comb begin
    log_push  = timeout_fire || (r1_resolve && r1_class != RspMatch);
    log_entry = '{class_id: ElogSnoopTimeout, source: SrcHost0, tag: '0, addr: '0};
    if (timeout_fire) begin
      log_entry.source = source_e'(expired_host);
      log_entry.tag    = HostTagWidth'(check_tag_q);
    end else begin
      log_entry.source = source_e'(r1_host_q);
      log_entry.tag    = HostTagWidth'(r1_tag_q);
      case (r1_class)
        RspLate:     log_entry.class_id = ElogSnoopLate;
        RspBadState: log_entry.class_id = ElogSnoopState;
        default:     log_entry.class_id = ElogSnoopTag;
      endcase
    end
  end

  // A report that finds the queue full is dropped and counted as lost.
  ak_fifo #(
      .WIDTH($bits(elog_entry_t)),
      .DEPTH(ElogDepth)
  ) u_elog (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(log_push),
      .push_ready(log_push_ready),
      .push_data (log_entry),
      .pop_valid (elog.valid),
      .pop_ready (elog.ready),
      .pop_data  (elog.entry),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     (),
      .full      (),
      .empty     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_lost_q <= 1'b0;
    end else begin
      log_lost_q <= log_push && !log_push_ready;
    end
  end

  assign elog.lost = log_lost_q;

  // EVENTS
  // Both hosts can report a snoop sent in one cycle and the counter takes one
  // event a cycle, so the second waits in a backlog.
  always_comb begin
    sent_total = sent_backlog_q;
    for (int host = 0; host < HOSTS; host++) begin
      sent_total = sent_total + BacklogWidth'(sent_valid[host]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_backlog_q  <= '0;
      snoop_sent_q    <= 1'b0;
      snoop_timeout_q <= 1'b0;
    end else begin
      sent_backlog_q  <= sent_total - BacklogWidth'(sent_total != '0);
      snoop_sent_q    <= sent_total != '0;
      snoop_timeout_q <= timeout_fire;
    end
  end

  assign snoop_sent    = snoop_sent_q;
  assign snoop_timeout = snoop_timeout_q;

  // WRITEBACK CHECK
  for (genvar slot = 0; slot < MaxSnoops; slot++) begin : g_wb
    localparam int unsigned SlotHost = (HOSTS == 2) ? slot / SlotsPerHost : 0;

    assign wb_slot_hit[slot] = snoop.wb_check_host[SlotHost] &&
        slot_state_q[slot] inside {SlotQueued, SlotIssued, SlotSent} &&
        slot_line_q[slot][SetBits-1:0] == snoop.wb_check_line[SetBits-1:0] &&
        (slot_set_q[slot] ||
         slot_line_q[slot][LineAddrWidth-1:SetBits] == snoop.wb_check_line[LineAddrWidth-1:SetBits]);
  end

  assign snoop.wb_check_live = snoop.wb_check_valid && wb_slot_hit != '0;
  assign snoop.wb_check_quarantined = snoop.wb_check_valid &&
      (wb_quarantined & snoop.wb_check_host[HOSTS-1:0]) != '0;

endmodule
