// Assertions bound into ak_ingress_tags.
module ak_ingress_tags_chk
  import ak_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic [(1<<HostTagWidth)-1:0] in_use,
    input logic                         ndr_release,
    input logic [     HostTagWidth-1:0] ndr_release_tag,
    input logic                         drs_release,
    input logic [     HostTagWidth-1:0] drs_release_tag,
    input logic                         req_take,
    input logic [     HostTagWidth-1:0] req_tag,
    input logic                         req_in_use,
    input logic                         rwd_take,
    input logic [     HostTagWidth-1:0] rwd_tag,
    input logic                         rwd_in_use,
    input logic                         ndr_clear_valid,
    input logic [     HostTagWidth-1:0] ndr_clear_tag,
    input logic                         drs_clear_valid,
    input logic [     HostTagWidth-1:0] drs_clear_tag
);

  function automatic logic taken_now(input logic [HostTagWidth-1:0] tag);
    return (req_take && req_tag == tag) || (rwd_take && rwd_tag == tag);
  endfunction

  // RELEASE MODEL
  // A release is pending in the cycle after its arrival unless a handshake
  // took its tag in the arrival cycle, and it lands in the bitmap one cycle
  // later unless a handshake took its tag while it was pending.
  logic                    ndr_pending_q;
  logic [HostTagWidth-1:0] ndr_pending_tag_q;
  logic                    drs_pending_q;
  logic [HostTagWidth-1:0] drs_pending_tag_q;
  logic                    ndr_landed_q;
  logic [HostTagWidth-1:0] ndr_landed_tag_q;
  logic                    drs_landed_q;
  logic [HostTagWidth-1:0] drs_landed_tag_q;
  logic                    ndr_arrival_taken;
  logic                    drs_arrival_taken;
  logic                    ndr_pending_taken;
  logic                    drs_pending_taken;

  assign ndr_arrival_taken = taken_now(ndr_clear_tag);
  assign drs_arrival_taken = taken_now(drs_clear_tag);
  assign ndr_pending_taken = taken_now(ndr_pending_tag_q);
  assign drs_pending_taken = taken_now(drs_pending_tag_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ndr_pending_q <= 1'b0;
      drs_pending_q <= 1'b0;
      ndr_landed_q  <= 1'b0;
      drs_landed_q  <= 1'b0;
    end else begin
      ndr_pending_q <= ndr_clear_valid && !ndr_arrival_taken;
      drs_pending_q <= drs_clear_valid && !drs_arrival_taken;
      ndr_landed_q  <= ndr_pending_q && !ndr_pending_taken;
      drs_landed_q  <= drs_pending_q && !drs_pending_taken;
    end
  end

  always_ff @(posedge clk) begin
    ndr_pending_tag_q <= ndr_clear_tag;
    drs_pending_tag_q <= drs_clear_tag;
    ndr_landed_tag_q  <= ndr_pending_tag_q;
    drs_landed_tag_q  <= drs_pending_tag_q;
  end

  // A tag is held while its bit is set and no pending release frees it. A
  // held tag is in flight for the lookup unless its release arrives now.
  function automatic logic held(input logic [HostTagWidth-1:0] tag);
    return in_use[tag] && !(ndr_pending_q && ndr_pending_tag_q == tag) &&
        !(drs_pending_q && drs_pending_tag_q == tag);
  endfunction

  function automatic logic in_flight(input logic [HostTagWidth-1:0] tag);
    return held(tag) && !(ndr_clear_valid && ndr_clear_tag == tag) &&
        !(drs_clear_valid && drs_clear_tag == tag);
  endfunction

  // The functions read the bitmap directly, so their results are taken into
  // nets that the assertions sample.
  logic                    req_known;
  logic                    rwd_known;
  logic                    req_expected;
  logic                    rwd_expected;
  logic                    ndr_tag_held;
  logic                    drs_tag_held;
  logic                    req_take_q;
  logic                    rwd_take_q;
  logic                    req_take_q2;
  logic                    rwd_take_q2;
  logic [HostTagWidth-1:0] req_tag_q;
  logic [HostTagWidth-1:0] rwd_tag_q;
  logic [HostTagWidth-1:0] req_tag_q2;
  logic [HostTagWidth-1:0] rwd_tag_q2;
  logic                    req_tag_q_marked;
  logic                    rwd_tag_q_marked;
  logic                    req_tag_q2_marked;
  logic                    rwd_tag_q2_marked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_take_q  <= 1'b0;
      rwd_take_q  <= 1'b0;
      req_take_q2 <= 1'b0;
      rwd_take_q2 <= 1'b0;
    end else begin
      req_take_q  <= req_take;
      rwd_take_q  <= rwd_take;
      req_take_q2 <= req_take_q;
      rwd_take_q2 <= rwd_take_q;
    end
  end

  always_ff @(posedge clk) begin
    req_tag_q  <= req_tag;
    rwd_tag_q  <= rwd_tag;
    req_tag_q2 <= req_tag_q;
    rwd_tag_q2 <= rwd_tag_q;
  end

  assign req_known = !$isunknown({req_tag, ndr_clear_valid, drs_clear_valid});
  assign rwd_known = !$isunknown({rwd_tag, req_take, req_tag, ndr_clear_valid, drs_clear_valid});
  assign req_expected = in_flight(req_tag);
  assign rwd_expected = in_flight(rwd_tag) || (req_take && req_tag == rwd_tag);
  assign ndr_tag_held = held(ndr_clear_tag);
  assign drs_tag_held = held(drs_clear_tag);
  assign req_tag_q_marked = in_use[req_tag_q];
  assign rwd_tag_q_marked = in_use[rwd_tag_q];
  assign req_tag_q2_marked = in_use[req_tag_q2];
  assign rwd_tag_q2_marked = in_use[rwd_tag_q2];

  // LOOKUP
  // Of a Req and an RwD with one tag in one cycle, the RwD is the reuse.
  a_req_lookup_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) req_known |-> req_in_use == req_expected)
  else $error("ak_ingress_tags: Req lookup disagrees with the tags in flight");

  a_rwd_lookup_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) rwd_known |-> rwd_in_use == rwd_expected)
  else $error("ak_ingress_tags: RwD lookup disagrees with the tags in flight");

  a_ndr_clear_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) ndr_clear_valid |-> ndr_tag_held)
  else $error("ak_ingress_tags: NDR released a tag that was not in flight");

  a_drs_clear_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) drs_clear_valid |-> drs_tag_held)
  else $error("ak_ingress_tags: DRS released a tag that was not in flight");

  a_one_release_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ndr_clear_valid && drs_clear_valid |-> ndr_clear_tag != drs_clear_tag)
  else $error("ak_ingress_tags: one tag released on NDR and DRS together");

  // PENDING RELEASES
  a_ndr_release_landing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ndr_release == ndr_pending_q && (!ndr_pending_q || ndr_release_tag == ndr_pending_tag_q))
  else $error("ak_ingress_tags: NDR release landing disagrees with the arrivals");

  a_drs_release_landing :
  assert property (@(posedge clk) disable iff (!rst_n)
      drs_release == drs_pending_q && (!drs_pending_q || drs_release_tag == drs_pending_tag_q))
  else $error("ak_ingress_tags: DRS release landing disagrees with the arrivals");

  // A taken tag is marked in the next two cycles, whether it was free or the
  // message is a reuse. A release that arrives with the handshake belongs to
  // the previous holder and must not clear the bit.
  a_req_take_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) req_take_q |-> req_tag_q_marked)
  else $error("ak_ingress_tags: Req tag not marked in flight after its handshake");

  a_rwd_take_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) rwd_take_q |-> rwd_tag_q_marked)
  else $error("ak_ingress_tags: RwD tag not marked in flight after its handshake");

  a_req_take_stays :
  assert property (@(posedge clk) disable iff (!rst_n) req_take_q2 |-> req_tag_q2_marked)
  else $error("ak_ingress_tags: Req tag cleared in the second cycle after its handshake");

  a_rwd_take_stays :
  assert property (@(posedge clk) disable iff (!rst_n) rwd_take_q2 |-> rwd_tag_q2_marked)
  else $error("ak_ingress_tags: RwD tag cleared in the second cycle after its handshake");

  // RELEASE LANDING
  a_ndr_release_lands :
  assert property (@(posedge clk) disable iff (!rst_n) ndr_landed_q |-> !in_use[ndr_landed_tag_q])
  else $error("ak_ingress_tags: NDR release did not clear its tag");

  a_drs_release_lands :
  assert property (@(posedge clk) disable iff (!rst_n) drs_landed_q |-> !in_use[drs_landed_tag_q])
  else $error("ak_ingress_tags: DRS release did not clear its tag");

endmodule
