// Back-invalidate engine: snoop slots, tags, timeouts, response matching and dirty landings.
module ak_snoop_engine
  import ak_pkg::*, ak_snoop_pkg::*;
#(
    parameter int unsigned HOSTS       = 2,
    parameter int unsigned FILTER_SETS = 4096,
    parameter int unsigned WAIT_DEPTH  = MaxSnoops / HOSTS  // requests waiting per set of targets
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,    // windows, snoop timeout, quarantine and containment only
    /* verilator lint_on UNUSEDSIGNAL */

    ak_snoop_if.engine   snoop,
    ak_setinv_if.engine  setinv,
    ak_filter_if.engine  filter,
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
  localparam int unsigned BacklogWidth = 8;
  localparam int unsigned ArrivalWidth = 2;

  if (HOSTS < 1 || HOSTS > NumHosts) begin : g_bad_hosts
    $error("ak_snoop_engine: HOSTS must be 1 or 2");
  end
  if (SetBits < FilterBankWidth || SetBits > FilterSetWidthMax ||
      FILTER_SETS != (1 << SetBits)) begin : g_bad_sets
    $error("ak_snoop_engine: FILTER_SETS must be a power of two from 8 to 4096");
  end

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

  // CONFIGURATION
  // The register block is on the far side of the core and these fields feed
  // wide logic (the tag table writes and the window adders), so they are
  // registered here. The registers written through APB are static for far
  // longer than the extra cycle.
  logic [QuarantineBoundWidth-1:0] quarantine_bound_q;
  window_t [HOSTS-1:0] private_window_q;
  window_t shared_window_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quarantine_bound_q <= '0;
      private_window_q   <= '0;
      shared_window_q    <= '0;
    end else begin
      quarantine_bound_q <= cfg.quarantine_bound;
      private_window_q   <= cfg.private_window[HOSTS-1:0];
      shared_window_q    <= cfg.shared_window[0];
    end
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

  // Set invalidation contexts, one per lock entry of the filter
  logic [SetInvLive-1:0] setinv_active_q;
  logic [SetInvLive-1:0][HOSTS-1:0] setinv_hosts_q;
  logic [SetInvLive-1:0][HOSTS-1:0] setinv_pending_q;
  logic [SetInvLive-1:0][HOSTS-1:0] setinv_timed_out_q;
  logic [SetInvLive-1:0][HOSTS-1:0][SnoopSlotWidth-1:0] setinv_slot_q;
  logic [SetInvLive-1:0][SetBits-1:0] setinv_set_q;

  // FREE SLOTS AND TAGS
  logic [HOSTS-1:0] slot_offer_valid;
  logic [HOSTS-1:0][SnoopSlotWidth-1:0] slot_offer;
  logic [HOSTS-1:0] slot_give_valid;
  logic [HOSTS-1:0][SnoopSlotWidth-1:0] slot_give;
  logic [HOSTS-1:0] tag_offer_valid;
  logic [HOSTS-1:0][SnoopTagWidth-1:0] tag_offer;
  logic [HOSTS-1:0] tagless;
  logic [HOSTS-1:0] tag_take;
  logic [HOSTS-1:0] host_room;

  // ACCEPTANCE
  snoop_req_t take_req;
  logic [HOSTS-1:0] setinv_targets;
  logic [SetInvIdWidth-1:0] setinv_id;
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

  // RESPONSES AND TIMEOUTS
  tag_entry_t [HOSTS-1:0] lookup_entry;
  tag_entry_t [HOSTS-1:0] arrival_entry;
  logic [HOSTS-1:0] held_still;
  logic [HOSTS-1:0][SnoopTagWidth-1:0] arrival_tag;
  logic [SnoopTagWidth-1:0] held_tag;
  logic [QuarantineIndexWidth-1:0] held_index;
  logic held_late;
  logic [HOSTS-1:0] tag_free;
  logic [HOSTS-1:0] tag_timeout;
  logic [SnoopTagWidth-1:0] timeout_tag;
  logic timeout_set;
  logic [LineAddrWidth-1:0] timeout_line;
  logic [MaxSnoops-1:0] running;
  logic [HOSTS-1:0] arrival_hit;
  logic [HOSTS-1:0][SnoopSlotWidth-1:0] arrival_slot;
  logic rejected;
  logic [SnoopSlotWidth-1:0] rejected_slot;

  // RESOLUTION
  logic timeout_fire;
  logic resolve_valid;
  logic [SnoopSlotWidth-1:0] resolve_slot;
  logic [SnoopHostWidth-1:0] resolve_host;
  logic resolve_set;
  logic resolve_pair;
  logic [SnoopSlotWidth-1:0] resolve_partner;
  logic [EntryWidth-1:0] resolve_entry;
  logic outcome_dirty;
  logic outcome_poison;
  logic outcome_timed_out;
  logic inv_finish;
  logic partner_note;
  logic [HOSTS-1:0] resolve_host_bit;
  logic [SetInvLive-1:0] setinv_hit;
  logic [SetInvLive-1:0][HOSTS-1:0] setinv_left;
  logic [SetInvLive-1:0][HOSTS-1:0] setinv_timed_out;
  logic [SetInvLive-1:0] setinv_finish_hit;
  logic setinv_finish;
  logic [SetInvIdWidth-1:0] setinv_finish_id;
  logic [MaxSnoops-1:0] slot_release;

  // OUTPUTS
  logic done_valid_q;
  snoop_done_t done_q;
  logic setinv_done_valid_q;
  logic [SetInvIdWidth-1:0] setinv_done_id_q;
  logic [HOSTS-1:0] setinv_done_timed_out_q;
  logic snoop_timeout_q;
  logic snoop_sent_q;
  logic [BacklogWidth-1:0] sent_backlog_q;
  logic [BacklogWidth-1:0] sent_total;
  logic [MaxSnoops-1:0] wb_slot_hit;
  logic [HOSTS-1:0] wb_quarantined;

  // EXCLUSIVE GRANTS
  logic [FilterResultPorts-1:0][HOSTS-1:0] grant_host_q;
  logic [FilterResultPorts-1:0][LineAddrWidth-1:0] grant_line_q;
  logic [HOSTS-1:0][FilterResultPorts-1:0] grant_to_host;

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
        .quarantine_bound (quarantine_bound_q),
        .contained        (cfg.contained[host]),
        .offer_valid      (tag_offer_valid[host]),
        .offer_tag        (tag_offer[host]),
        .tagless          (tagless[host]),
        .take             (accept_targets[host]),
        .take_slot        (slot_offer[host]),
        .lookup_tag       (rsp[host].tag),
        .lookup_entry     (lookup_entry[host]),
        .arrival_tag      (arrival_tag[host]),
        .arrival_entry    (arrival_entry[host]),
        .held_index       (held_index),
        .held_tag         (held_tag),
        .held_still       (held_still[host]),
        .free_valid       (tag_free[host]),
        .free_tag         (held_tag),
        .free_late        (held_late),
        .free_index       (held_index),
        .timeout_valid    (tag_timeout[host]),
        .timeout_tag      (timeout_tag),
        .timeout_set      (timeout_set),
        .timeout_line     (timeout_line),
        .grant_valid      (grant_to_host[host]),
        .grant_line       (grant_line_q),
        .check_line       (snoop.wb_check_line),
        .check_quarantined(wb_quarantined[host])
    );

    ak_snoop_issue #(
        .DEPTH     (SlotsPerHost),
        .USE_SHARED(HOSTS == 2)
    ) u_issue (
        .clk           (clk),
        .rst_n         (rst_n),
        .private_window(private_window_q[host]),
        .shared_window (shared_window_q),
        .accept_valid  (tag_take[host]),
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

  // A host whose tags are all quarantined or retired still offers its slots.
  // Its targets then go without a tag and time out unsent.
  assign host_room = slot_offer_valid & (tag_offer_valid | tagless);
  assign tag_take  = accept_targets & tag_offer_valid;

  // REQUEST QUEUES
  // One queue per set of targets (host 0, host 1, both), each as deep as a
  // host's cap, so a host without a free slot or tag holds up only the
  // requests that include it and never the port.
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
  // A set invalidation goes first. It is rare and holds a set locked. It
  // takes the context named by the filter's lock entry, so set invalidations
  // of different sets are live at once.
  assign setinv_targets = setinv.req.hosts[HOSTS-1:0];
  assign setinv_id = setinv.req.id;
  assign setinv.req_ready = !setinv_active_q[setinv_id] && (setinv_targets & ~host_room) == '0;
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

  // RESPONSES AND TIMEOUTS
  always_comb begin
    for (int slot = 0; slot < MaxSnoops; slot++) begin
      running[slot] = (slot_state_q[slot] == SlotSent && slot_arrived_q[slot] == '0) ||
          slot_state_q[slot] == SlotTagless;
    end
  end

  ak_snoop_resolve #(
      .HOSTS           (HOSTS),
      .QUARANTINE_DEPTH(QuarantineDepth)
  ) u_resolve (
      .clk              (clk),
      .rst_n            (rst_n),
      .timeout          (cfg.snoop_timeout),
      .rsp_valid        (rsp_valid),
      .rsp_ready        (rsp_ready),
      .rsp              (rsp),
      .arrived          (arrived),
      .arrived_tag      (arrived_tag),
      .lookup_entry     (lookup_entry),
      .arrival_entry    (arrival_entry),
      .held_still       (held_still),
      .arrival_tag      (arrival_tag),
      .held_tag         (held_tag),
      .held_index       (held_index),
      .held_late        (held_late),
      .tag_free         (tag_free),
      .tag_timeout      (tag_timeout),
      .timeout_tag      (timeout_tag),
      .timeout_set      (timeout_set),
      .timeout_line     (timeout_line),
      .sent_valid       (sent_valid),
      .sent_slot        (sent_slot),
      .running          (running),
      .slot_state       (slot_state_q),
      .slot_set         (slot_set_q),
      .slot_line        (slot_line_q),
      .slot_tag         (slot_tag_q),
      .slot_entry       (slot_entry_q),
      .slot_may_dirty   (slot_may_dirty_q),
      .slot_land        (slot_land_q),
      .slot_pair        (slot_pair_q),
      .slot_partner     (slot_partner_q),
      .slot_partner_done(slot_partner_done_q),
      .slot_dirty       (slot_dirty_q),
      .slot_poison      (slot_poison_q),
      .slot_timed_out   (slot_timed_out_q),
      .arrival_hit      (arrival_hit),
      .arrival_slot     (arrival_slot),
      .rejected         (rejected),
      .rejected_slot    (rejected_slot),
      .land_valid       (snoop.land_valid),
      .land_ready       (snoop.land_ready),
      .land_entry       (snoop.land_entry),
      .lbuf_wr          (lbuf_wr),
      .timeout_fire     (timeout_fire),
      .resolve_valid    (resolve_valid),
      .resolve_slot     (resolve_slot),
      .resolve_host     (resolve_host),
      .resolve_set      (resolve_set),
      .resolve_pair     (resolve_pair),
      .resolve_partner  (resolve_partner),
      .resolve_entry    (resolve_entry),
      .outcome_dirty    (outcome_dirty),
      .outcome_poison   (outcome_poison),
      .outcome_timed_out(outcome_timed_out),
      .inv_finish       (inv_finish),
      .partner_note     (partner_note),
      .elog             (elog)
  );

  // SET INVALIDATION RESOLUTION
  // The resolved slot is matched against the slots that the contexts still
  // wait on, which is a compare per context and host beside the slot table
  // read. A context finishes when its last host answers or times out.
  assign resolve_host_bit = HOSTS'(1) << resolve_host;

  always_comb begin
    setinv_finish    = 1'b0;
    setinv_finish_id = '0;
    for (int invalidation = 0; invalidation < SetInvLive; invalidation++) begin
      setinv_hit[invalidation] = 1'b0;
      for (int host = 0; host < HOSTS; host++) begin
        setinv_hit[invalidation] = setinv_hit[invalidation] ||
            (setinv_pending_q[invalidation][host] && setinv_slot_q[invalidation][host] == resolve_slot);
      end
      setinv_hit[invalidation] = setinv_hit[invalidation] && resolve_valid && resolve_set;
      setinv_left[invalidation] = setinv_pending_q[invalidation] & ~resolve_host_bit;
      setinv_timed_out[invalidation]  = setinv_timed_out_q[invalidation] |
          ({HOSTS{timeout_fire}} & resolve_host_bit);
      setinv_finish_hit[invalidation] = setinv_hit[invalidation] && setinv_left[invalidation] == '0;
      if (setinv_finish_hit[invalidation]) begin
        setinv_finish    = 1'b1;
        setinv_finish_id = SetInvIdWidth'(invalidation);
      end
    end
  end

  // SLOT RELEASE
  always_comb begin
    slot_release    = '0;
    slot_give_valid = '0;
    slot_give       = '0;
    if (inv_finish) begin
      slot_release[resolve_slot]    = 1'b1;
      slot_give_valid[resolve_host] = 1'b1;
      slot_give[resolve_host]       = resolve_slot;
      if (resolve_pair) begin
        slot_release[resolve_partner]                       = 1'b1;
        slot_give_valid[snoop_host(HOSTS, resolve_partner)] = 1'b1;
        slot_give[snoop_host(HOSTS, resolve_partner)]       = resolve_partner;
      end
    end
    for (int invalidation = 0; invalidation < SetInvLive; invalidation++) begin
      for (int host = 0; host < HOSTS; host++) begin
        if (setinv_finish_hit[invalidation] && setinv_hosts_q[invalidation][host]) begin
          slot_release[setinv_slot_q[invalidation][host]] = 1'b1;
          slot_give_valid[host]                           = 1'b1;
          slot_give[host]                                 = setinv_slot_q[invalidation][host];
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
    assign rejected_here = rejected && rejected_slot == SnoopSlotWidth'(slot);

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
        slot_state_q[slot] <= tag_offer_valid[SlotHost] ? SlotQueued : SlotTagless;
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
      if (!rst_n) begin
        slot_set_q[slot]       <= 1'b0;
        slot_line_q[slot]      <= '0;
        slot_tag_q[slot]       <= '0;
        slot_entry_q[slot]     <= '0;
        slot_may_dirty_q[slot] <= 1'b0;
        slot_land_q[slot]      <= 1'b0;
        slot_partner_q[slot]   <= '0;
      end else if (slot_alloc[slot]) begin
        slot_set_q[slot]       <= setinv_accept;
        slot_line_q[slot]      <= accept_line;
        slot_tag_q[slot]       <= tag_offer[SlotHost];
        slot_entry_q[slot]     <= setinv_accept ? '0 : take_req.entry;
        slot_may_dirty_q[slot] <= take_req.excl_hosts[SlotHost] && !setinv_accept;
        slot_land_q[slot]      <= take_req.land_dirty && !setinv_accept;
        slot_partner_q[slot]   <= (SlotHost == 0) ? accept_last : accept_first;
      end
    end
  end

  // SET INVALIDATION
  for (genvar invalidation = 0; invalidation < SetInvLive; invalidation++) begin : g_setinv
    logic start;

    assign start = setinv_accept && setinv_id == SetInvIdWidth'(invalidation);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        setinv_active_q[invalidation]    <= 1'b0;
        setinv_hosts_q[invalidation]     <= '0;
        setinv_pending_q[invalidation]   <= '0;
        setinv_timed_out_q[invalidation] <= '0;
      end else if (start) begin
        setinv_active_q[invalidation]    <= 1'b1;
        setinv_hosts_q[invalidation]     <= setinv_targets;
        setinv_pending_q[invalidation]   <= setinv_targets;
        setinv_timed_out_q[invalidation] <= '0;
      end else if (setinv_hit[invalidation]) begin
        setinv_active_q[invalidation]    <= !setinv_finish_hit[invalidation];
        setinv_pending_q[invalidation]   <= setinv_left[invalidation];
        setinv_timed_out_q[invalidation] <= setinv_timed_out[invalidation];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        setinv_slot_q[invalidation] <= '0;
        setinv_set_q[invalidation]  <= '0;
      end else if (start) begin
        setinv_slot_q[invalidation] <= slot_offer;
        setinv_set_q[invalidation]  <= setinv.req.set[SetBits-1:0];
      end
    end
  end

  // DONE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q            <= 1'b0;
      setinv_done_valid_q     <= 1'b0;
      setinv_done_id_q        <= '0;
      setinv_done_timed_out_q <= '0;
    end else begin
      done_valid_q        <= inv_finish;
      setinv_done_valid_q <= setinv_finish;
      if (setinv_finish) begin
        setinv_done_id_q        <= setinv_finish_id;
        setinv_done_timed_out_q <= setinv_timed_out[setinv_finish_id];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= '0;
    end else if (inv_finish) begin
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
  assign setinv.done_id        = setinv_done_id_q;
  assign setinv.done_timed_out = NumHosts'(setinv_done_timed_out_q);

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

  // EXCLUSIVE GRANTS
  // A pass that makes a host the exclusive holder of a line ends the
  // writeback match of that host's quarantine entries for the line. The
  // results are registered first because they come from the far side of the
  // core. A writeback of the new copy reaches its check only after the grant
  // has been sent to the host, many cycles later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_host_q <= '0;
    end else begin
      for (int port = 0; port < FilterResultPorts; port++) begin
        for (int host = 0; host < HOSTS; host++) begin
          grant_host_q[port][host] <= filter.result_valid[port] &&
              filter.result[port].status == PassDone && filter.result[port].grant == GrantE &&
              filter.result_source[port] == source_e'(host);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_line_q <= '0;
    end else begin
      grant_line_q <= filter.result_line;
    end
  end

  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      for (int port = 0; port < FilterResultPorts; port++) begin
        grant_to_host[host][port] = grant_host_q[port][host];
      end
    end
  end

  // WRITEBACK CHECK
  logic [MaxSnoops-1:0] wb_line_hit;  // live INV of the line itself

  for (genvar slot = 0; slot < MaxSnoops; slot++) begin : g_wb
    localparam int unsigned SlotHost = (HOSTS == 2) ? slot / SlotsPerHost : 0;

    assign wb_slot_hit[slot] = snoop.wb_check_host[SlotHost] &&
        slot_state_q[slot] inside {SlotQueued, SlotIssued, SlotSent, SlotTagless} &&
        slot_line_q[slot][SetBits-1:0] == snoop.wb_check_line[SetBits-1:0] &&
        (slot_set_q[slot] ||
         slot_line_q[slot][LineAddrWidth-1:SetBits] == snoop.wb_check_line[LineAddrWidth-1:SetBits]);
    assign wb_line_hit[slot] = wb_slot_hit[slot] && !slot_set_q[slot];
  end

  assign snoop.wb_check_live = snoop.wb_check_valid && wb_slot_hit != '0;
  assign snoop.wb_check_line_live = snoop.wb_check_valid && wb_line_hit != '0;
  assign snoop.wb_check_quarantined = snoop.wb_check_valid &&
      (wb_quarantined & snoop.wb_check_host[HOSTS-1:0]) != '0;

  // A context keeps its hosts and answers after it is done, and the filter
  // tells which contexts still belong to a locked set.
  logic [SetInvLive-1:0] wb_set_answered;

  always_comb begin
    for (int invalidation = 0; invalidation < SetInvLive; invalidation++) begin
      wb_set_answered[invalidation] = setinv.held[invalidation] &&
          setinv_set_q[invalidation] == snoop.wb_check_line[SetBits-1:0] &&
          (setinv_hosts_q[invalidation] & ~setinv_pending_q[invalidation] &
           snoop.wb_check_host[HOSTS-1:0]) != '0;
    end
  end

  assign snoop.wb_check_set_answered = snoop.wb_check_valid && wb_set_answered != '0;

endmodule
