// DRS channel: line data for tracker reads and old values of atomics.
module ak_egress_drs
  import ak_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     trk_valid,
    output logic     trk_ready,
    input  rsp_t     trk_rsp,
    input  logic     amo_valid,
    output logic     amo_ready,
    input  amo_rsp_t amo_rsp,

    // LINE BUFFER READ
    output logic                  lbuf_req_valid,
    input  logic                  lbuf_req_ready,
    output logic [EntryWidth-1:0] lbuf_req_entry,
    input  logic                  lbuf_rsp_valid,
    input  logic [ LineWidth-1:0] lbuf_rsp_data,

    output logic                    drs_valid,
    input  logic                    drs_ready,
    output logic [HostTagWidth-1:0] drs_tag,
    output logic [   LineWidth-1:0] drs_data,
    output logic                    drs_poison,
    output logic [             1:0] drs_state,
    input  logic                    drs_credit,

    output logic [CountWidth-1:0] held_next,  // messages held after this cycle
    output logic                  sent
);

  localparam int unsigned SrcTracker = 0;
  localparam int unsigned SrcAtomic = 1;

  typedef struct packed {
    logic [HostTagWidth-1:0] tag;
    logic [LineWidth-1:0]    data;
    logic                    poison;
    grant_state_e            state;
  } drs_word_t;

  logic         [   CountWidth-1:0] held_q;
  logic                             space;
  logic         [              1:0] request;
  logic         [              1:0] arb_grant;
  logic                             unused_grant_index;
  logic                             hold_tracker_q;
  logic                             grant_tracker;
  logic                             grant_atomic;
  logic                             trk_accept;
  logic                             amo_accept;
  logic                             accepted;
  logic                             advance;

  logic                             land_valid_q;
  logic                             land_atomic_q;
  logic         [ HostTagWidth-1:0] land_tag_q;
  logic                             land_poison_q;
  grant_state_e                     land_state_q;
  logic         [ AmoDataWidth-1:0] land_value_q;
  drs_word_t                        push_word;

  logic                             unused_push_ready;
  logic                             head_valid;
  drs_word_t                        head;
  logic         [   CountWidth-1:0] unused_count;
  logic                             unused_full;
  logic                             unused_empty;
  logic                             credit_avail;
  logic         [TxCreditWidth-1:0] unused_credit_count;
  logic                             unused_rsp_valid;
  logic                             unused_source;

  // SPACE
  // held_q counts a message from acceptance until it is sent, so the one in
  // the landing register always finds a free queue entry.
  assign space = held_q != CountWidth'(DEPTH);
  assign held_next = held_q + CountWidth'(accepted) - CountWidth'(sent);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_next;
    end
  end

  // MERGE
  assign request = {amo_valid && space, trk_valid && space};

  ak_rr_arb #(
      .NUM_REQ(2)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request),
      .advance    (advance),
      .grant      (arb_grant),
      .grant_index(unused_grant_index)
  );

  // A line read refused by the buffer keeps the grant, so that the read
  // request stays asserted until it is taken.
  assign grant_tracker  = hold_tracker_q || arb_grant[SrcTracker];
  assign grant_atomic   = !hold_tracker_q && arb_grant[SrcAtomic];

  assign lbuf_req_valid = grant_tracker;
  assign lbuf_req_entry = trk_rsp.entry;
  assign trk_accept     = grant_tracker && lbuf_req_ready;
  assign amo_accept     = grant_atomic;
  assign trk_ready      = trk_accept;
  assign amo_ready      = amo_accept;
  assign accepted       = trk_accept || amo_accept;
  assign advance        = (trk_accept && arb_grant[SrcTracker]) || amo_accept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_tracker_q <= 1'b0;
      land_valid_q   <= 1'b0;
    end else begin
      hold_tracker_q <= lbuf_req_valid && !lbuf_req_ready;
      land_valid_q   <= accepted;
    end
  end

  // LANDING
  // A poisoned line is never granted, so its state falls back to GrantI here
  // whatever the descriptor carried.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_atomic_q <= 1'b0;
      land_tag_q    <= '0;
      land_poison_q <= 1'b0;
      land_state_q  <= GrantI;
    end else if (accepted) begin
      land_atomic_q <= amo_accept;
      land_tag_q    <= amo_accept ? amo_rsp.tag : trk_rsp.tag;
      land_poison_q <= amo_accept ? amo_rsp.poison : trk_rsp.poison;
      land_state_q  <= (amo_accept || trk_rsp.poison) ? GrantI : trk_rsp.state;
    end
  end

  always_ff @(posedge clk) begin
    if (accepted) begin
      land_value_q <= amo_rsp.data;
    end
  end

  always_comb begin
    push_word.tag    = land_tag_q;
    push_word.poison = land_poison_q;
    push_word.state  = land_state_q;
    if (land_atomic_q) begin
      push_word.data = LineWidth'(land_value_q);
    end else begin
      push_word.data = lbuf_rsp_data;
    end
  end

  assign unused_rsp_valid = lbuf_rsp_valid;
  assign unused_source = ^{trk_rsp.source, trk_rsp.kind, trk_rsp.code, amo_rsp.source};

  // QUEUE
  ak_fifo #(
      .WIDTH($bits(drs_word_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(land_valid_q),
      .push_ready(unused_push_ready),
      .push_data (push_word),
      .pop_valid (head_valid),
      .pop_ready (sent),
      .pop_data  (head),
      .count     (unused_count),
      .full      (unused_full),
      .empty     (unused_empty)
  );

  // LINK
  ak_credit_tx #(
      .MAX_CREDITS((1 << TxCreditWidth) - 1)
  ) u_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .credit_in   (drs_credit),
      .consume     (sent),
      .credit_avail(credit_avail),
      .credit_count(unused_credit_count)
  );

  assign drs_valid  = head_valid && credit_avail;
  assign drs_tag    = head.tag;
  assign drs_data   = head.data;
  assign drs_poison = head.poison;
  assign drs_state  = head.state;
  assign sent       = drs_valid && drs_ready;

endmodule
