// Snoop response stage, dirty landing, timeouts and resolution of one target a cycle.
module ak_snoop_resolve
  import ak_pkg::*, ak_snoop_pkg::*;
#(
    parameter  int unsigned HOSTS                = 2,
    parameter  int unsigned QUARANTINE_DEPTH     = MaxSnoops / HOSTS,
    localparam int unsigned QuarantineIndexWidth = $clog2(QUARANTINE_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic [SnoopTimeoutWidth-1:0] timeout,

    // HOSTS
    input  logic   [HOSTS-1:0]                    rsp_valid,
    output logic   [HOSTS-1:0]                    rsp_ready,
    input  birsp_t [HOSTS-1:0]                    rsp,
    input  logic   [HOSTS-1:0]                    arrived,
    input  logic   [HOSTS-1:0][SnoopTagWidth-1:0] arrived_tag,

    // TAG TABLES
    input  tag_entry_t [               HOSTS-1:0]                    lookup_entry,
    input  tag_entry_t [               HOSTS-1:0]                    arrival_entry,
    input  logic       [               HOSTS-1:0]                    held_still,
    output logic       [               HOSTS-1:0][SnoopTagWidth-1:0] arrival_tag,
    output logic       [       SnoopTagWidth-1:0]                    held_tag,
    output logic       [QuarantineIndexWidth-1:0]                    held_index,
    output logic                                                     held_late,
    output logic       [               HOSTS-1:0]                    tag_free,
    output logic       [               HOSTS-1:0]                    tag_timeout,
    output logic       [       SnoopTagWidth-1:0]                    timeout_tag,
    output logic                                                     timeout_set,
    output logic       [       LineAddrWidth-1:0]                    timeout_line,

    // SLOT TABLE
    input  logic        [         HOSTS-1:0]                     sent_valid,
    input  logic        [         HOSTS-1:0][SnoopSlotWidth-1:0] sent_slot,
    input  logic        [     MaxSnoops-1:0]                     running,
    input  slot_state_e [     MaxSnoops-1:0]                     slot_state,
    input  logic        [     MaxSnoops-1:0]                     slot_set,
    input  logic        [     MaxSnoops-1:0][ LineAddrWidth-1:0] slot_line,
    input  logic        [     MaxSnoops-1:0][ SnoopTagWidth-1:0] slot_tag,
    input  logic        [     MaxSnoops-1:0][    EntryWidth-1:0] slot_entry,
    input  logic        [     MaxSnoops-1:0]                     slot_may_dirty,
    input  logic        [     MaxSnoops-1:0]                     slot_land,
    input  logic        [     MaxSnoops-1:0]                     slot_pair,
    input  logic        [     MaxSnoops-1:0][SnoopSlotWidth-1:0] slot_partner,
    input  logic        [     MaxSnoops-1:0]                     slot_partner_done,
    input  logic        [     MaxSnoops-1:0]                     slot_dirty,
    input  logic        [     MaxSnoops-1:0]                     slot_poison,
    input  logic        [     MaxSnoops-1:0]                     slot_timed_out,
    output logic        [         HOSTS-1:0]                     arrival_hit,
    output logic        [         HOSTS-1:0][SnoopSlotWidth-1:0] arrival_slot,
    output logic                                                 rejected,
    output logic        [SnoopSlotWidth-1:0]                     rejected_slot,

    // LANDING
    output logic                  land_valid,
    input  logic                  land_ready,
    output logic [EntryWidth-1:0] land_entry,

    // RESOLUTION
    output logic                      timeout_fire,
    output logic                      resolve_valid,
    output logic [SnoopSlotWidth-1:0] resolve_slot,
    output logic [SnoopHostWidth-1:0] resolve_host,
    output logic                      resolve_set,
    output logic                      resolve_pair,
    output logic [SnoopSlotWidth-1:0] resolve_partner,
    output logic [    EntryWidth-1:0] resolve_entry,
    output logic                      outcome_dirty,
    output logic                      outcome_poison,
    output logic                      outcome_timed_out,
    output logic                      inv_finish,
    output logic                      partner_note,       // first target of a pair resolved

    ak_lbuf_wr_if.client lbuf_wr,
    ak_elog_if.src       elog
);

  localparam int unsigned ElogDepth = 4;

  // RESPONSES
  logic [HOSTS-1:0] rsp_grant;
  logic [SnoopHostWidth-1:0] rsp_index;
  logic capture;

  logic r1_valid_q;
  logic [SnoopHostWidth-1:0] r1_host_q;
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

  // TIMEOUTS
  logic [SnoopSlotWidth-1:0] read_slot;
  logic expired_valid;
  logic [SnoopSlotWidth-1:0] expired_slot;
  logic [SnoopHostWidth-1:0] expired_host;
  logic expired_live;
  logic expired_answered;
  logic r1_blocks;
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
  logic check_tagless_q;
  logic [MaxSnoops-1:0] lapsed;

  // RESOLUTION
  logic resolve_landed;
  logic resolve_partner_done;
  logic request_complete;

  // ERROR LOG
  logic log_push;
  logic log_push_ready;
  elog_entry_t log_entry;
  logic log_lost_q;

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
      if (land_valid && land_ready) begin
        r1_granted_q <= 1'b1;
      end
      if (lbuf_wr.valid && lbuf_wr.ready) begin
        r1_written_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_host_q   <= '0;
      r1_tag_q    <= '0;
      r1_state_q  <= '0;
      r1_poison_q <= 1'b0;
      r1_entry_q  <= '0;
    end else if (capture) begin
      r1_host_q   <= rsp_index;
      r1_tag_q    <= rsp[rsp_index].tag;
      r1_state_q  <= rsp[rsp_index].state;
      r1_poison_q <= rsp[rsp_index].poison;
      r1_entry_q  <= lookup_entry[rsp_index];
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      r1_data_q <= rsp[rsp_index].data;
    end
  end

  assign held_tag = r1_tag_q;
  assign held_index = r1_entry_q.index[QuarantineIndexWidth-1:0];

  // RESPONSE CHECKS
  // The entry was read in the cycle the response was taken, before that
  // cycle's writes. A tag freed or released since then no longer finds its
  // slot on the link or its quarantine entry. Only a matching response waits
  // in the stage, and nothing but the stage itself changes its tag.
  assign r1_slot = r1_entry_q.index;
  assign r1_dirty = r1_state_q == RspStateWidth'(SnpRspDirty);

  always_comb begin
    r1_class = RspUnknown;
    if (r1_entry_q.state == TagQuarantined && held_still[r1_host_q]) begin
      r1_class = RspLate;
    end else if (r1_entry_q.state == TagBusy && slot_state[r1_slot] == SlotSent &&
                 slot_tag[r1_slot] == r1_tag_q) begin
      if (r1_state_q[1]) begin
        r1_class = RspBadState;
      end else if (r1_dirty && (slot_set[r1_slot] || !slot_may_dirty[r1_slot])) begin
        r1_class = RspBadState;
      end else begin
        r1_class = RspMatch;
      end
    end
  end

  assign held_late     = r1_class == RspLate;

  // DIRTY LANDING
  // The response waits here, and the channel stays held, until the tracker
  // grants the landing and the line is written into the slot.
  assign r1_land       = r1_valid_q && r1_class == RspMatch && r1_dirty && slot_land[r1_slot];
  assign land_valid    = r1_land && !r1_granted_q;
  assign land_entry    = slot_entry[r1_slot];
  assign lbuf_wr.valid = r1_land && r1_granted_q && !r1_written_q;
  assign lbuf_wr.entry = slot_entry[r1_slot];
  assign lbuf_wr.data  = r1_data_q;

  assign r1_resolve    = r1_valid_q && (!r1_land || r1_written_q) && !timeout_fire;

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
    if (!rst_n) begin
      arrived_tag_q <= '0;
    end else begin
      arrived_tag_q <= arrived_tag;
    end
  end

  assign arrival_tag = arrived_tag_q;

  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      arrival_slot[host] = arrival_entry[host].index;
      arrival_hit[host]  = arrived_q[host] && arrival_entry[host].state == TagBusy &&
          slot_state[arrival_slot[host]] == SlotSent &&
          slot_tag[arrival_slot[host]] == arrived_tag_q[host];
    end
  end

  assign rejected      = r1_resolve && r1_class == RspBadState;
  assign rejected_slot = r1_slot;

  // A tagless slot times out with no tag, so it quarantines nothing and
  // leaves the host's timeout count where it was.
  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      tag_free[host] = r1_resolve && r1_host_q == SnoopHostWidth'(host) &&
          (r1_class == RspMatch || r1_class == RspLate);
      tag_timeout[host] = timeout_fire && !check_tagless_q && expired_host == SnoopHostWidth'(host);
    end
  end

  // TIMEOUTS
  always_comb begin
    for (int slot = 0; slot < MaxSnoops; slot++) begin
      lapsed[slot] = slot_state[slot] == SlotTagless;
    end
  end

  ak_snoop_timer #(
      .HOSTS(HOSTS)
  ) u_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .timeout      (timeout),
      .sent_valid   (sent_valid),
      .sent_slot    (sent_slot),
      .running      (running),
      .lapsed       (lapsed),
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
      check_tagless_q      <= 1'b0;
    end else if (!timeout_wait) begin
      check_live_q         <= !check_stops;
      check_partner_done_q <= check_noted || slot_partner_done[read_slot];
      check_dirty_q        <= check_noted ? outcome_dirty : slot_dirty[read_slot];
      check_poison_q       <= check_noted ? outcome_poison : slot_poison[read_slot];
      check_timed_out_q    <= check_noted ? outcome_timed_out : slot_timed_out[read_slot];
      check_tagless_q      <= lapsed[read_slot];
    end else if (held_stops) begin
      check_live_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_tag_q     <= '0;
      check_set_q     <= '0;
      check_line_q    <= '0;
      check_entry_q   <= '0;
      check_pair_q    <= '0;
      check_partner_q <= '0;
    end else if (!timeout_wait) begin
      check_tag_q     <= slot_tag[read_slot];
      check_set_q     <= slot_set[read_slot];
      check_line_q    <= slot_line[read_slot];
      check_entry_q   <= slot_entry[read_slot];
      check_pair_q    <= slot_pair[read_slot];
      check_partner_q <= slot_partner[read_slot];
    end
  end

  assign timeout_tag = check_tag_q;
  assign timeout_set = check_set_q;
  assign timeout_line = check_line_q;

  // A response that has arrived, or waits in the stage as a match, stops the
  // timer. Any other response in the stage is resolved first, so that it is
  // judged against the tag as it was when it was taken. A tagless slot holds
  // a stale tag number, which an arrival must not match.
  assign expired_host = snoop_host(HOSTS, expired_slot);
  assign expired_live = expired_valid && check_live_q && (check_tagless_q ||
      !(arrived_q[expired_host] && arrived_tag_q[expired_host] == check_tag_q));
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
  assign resolve_host = snoop_host(HOSTS, resolve_slot);
  assign resolve_landed = !timeout_fire && r1_land;

  assign resolve_set = timeout_fire ? check_set_q : slot_set[r1_slot];
  assign resolve_pair = timeout_fire ? check_pair_q : slot_pair[r1_slot];
  assign resolve_partner = timeout_fire ? check_partner_q : slot_partner[r1_slot];
  assign resolve_partner_done = timeout_fire ? check_partner_done_q : slot_partner_done[r1_slot];
  assign resolve_entry = timeout_fire ? check_entry_q : slot_entry[r1_slot];

  assign request_complete = !resolve_pair || resolve_partner_done;
  assign outcome_dirty = timeout_fire ? check_dirty_q : (slot_dirty[r1_slot] || resolve_landed);
  assign outcome_poison = timeout_fire ? check_poison_q :
      (slot_poison[r1_slot] || (resolve_landed && r1_poison_q));
  assign outcome_timed_out = timeout_fire || slot_timed_out[r1_slot];

  assign inv_finish = resolve_valid && !resolve_set && request_complete;
  assign partner_note = resolve_valid && !resolve_set && !request_complete;

  // ERROR LOG
  always_comb begin
    log_push  = timeout_fire || (r1_resolve && r1_class != RspMatch);
    log_entry = '{class_id: ElogSnoopTimeout, source: SrcHost0, tag: '0, addr: '0};
    if (timeout_fire) begin
      log_entry.source = source_e'(expired_host);
      log_entry.tag    = check_tagless_q ? '0 : HostTagWidth'(check_tag_q);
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

endmodule
