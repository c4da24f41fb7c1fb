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

  // A tag with a registered release counts as free already.
  function automatic logic in_flight(input logic [HostTagWidth-1:0] tag);
    return in_use[tag] && !(ndr_release && ndr_release_tag == tag) &&
        !(drs_release && drs_release_tag == tag);
  endfunction

  // The function reads the bitmap directly, so its results are taken into
  // nets that the assertions sample.
  logic                    req_known;
  logic                    rwd_known;
  logic                    req_expected;
  logic                    rwd_expected;
  logic                    ndr_tag_in_flight;
  logic                    drs_tag_in_flight;
  logic                    req_take_q;
  logic                    rwd_take_q;
  logic [HostTagWidth-1:0] req_tag_q;
  logic [HostTagWidth-1:0] rwd_tag_q;
  logic                    req_tag_q_marked;
  logic                    rwd_tag_q_marked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_take_q <= 1'b0;
      rwd_take_q <= 1'b0;
    end else begin
      req_take_q <= req_take;
      rwd_take_q <= rwd_take;
    end
  end

  always_ff @(posedge clk) begin
    req_tag_q <= req_tag;
    rwd_tag_q <= rwd_tag;
  end

  assign req_known         = !$isunknown(req_tag);
  assign rwd_known         = !$isunknown({rwd_tag, req_take, req_tag});
  assign req_expected      = in_flight(req_tag);
  assign rwd_expected      = in_flight(rwd_tag) || (req_take && req_tag == rwd_tag);
  assign ndr_tag_in_flight = in_flight(ndr_clear_tag);
  assign drs_tag_in_flight = in_flight(drs_clear_tag);
  assign req_tag_q_marked  = in_use[req_tag_q];
  assign rwd_tag_q_marked  = in_use[rwd_tag_q];

  // LOOKUP
  // Of a Req and an RwD with one tag in one cycle, the RwD is the reuse.
  a_req_lookup_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) req_known |-> req_in_use == req_expected)
  else $error("ak_ingress_tags: Req lookup disagrees with the tags in flight");

  a_rwd_lookup_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) rwd_known |-> rwd_in_use == rwd_expected)
  else $error("ak_ingress_tags: RwD lookup disagrees with the tags in flight");

  a_ndr_clear_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) ndr_clear_valid |-> ndr_tag_in_flight)
  else $error("ak_ingress_tags: NDR released a tag that was not in flight");

  a_drs_clear_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) drs_clear_valid |-> drs_tag_in_flight)
  else $error("ak_ingress_tags: DRS released a tag that was not in flight");

  a_one_release_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ndr_clear_valid && drs_clear_valid |-> ndr_clear_tag != drs_clear_tag)
  else $error("ak_ingress_tags: one tag released on NDR and DRS together");

  // A taken tag is marked in the next cycle, whether it was free or the
  // message is a reuse, because a set wins over a release.
  a_req_take_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) req_take_q |-> req_tag_q_marked)
  else $error("ak_ingress_tags: Req tag not marked in flight after its handshake");

  a_rwd_take_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) rwd_take_q |-> rwd_tag_q_marked)
  else $error("ak_ingress_tags: RwD tag not marked in flight after its handshake");

  // RELEASE TIMING
  // The bitmap bit of every release is clear two cycles after it unless a
  // handshake took the tag again in between.
  logic                    ndr_expected_q;
  logic [HostTagWidth-1:0] ndr_expected_tag_q;
  logic                    drs_expected_q;
  logic [HostTagWidth-1:0] drs_expected_tag_q;
  logic                    ndr_landed_q;
  logic [HostTagWidth-1:0] ndr_landed_tag_q;
  logic                    drs_landed_q;
  logic [HostTagWidth-1:0] drs_landed_tag_q;

  function automatic logic taken_now(input logic [HostTagWidth-1:0] tag);
    return (req_take && req_tag == tag) || (rwd_take && rwd_tag == tag);
  endfunction

  logic ndr_expected_taken;
  logic drs_expected_taken;

  assign ndr_expected_taken = taken_now(ndr_expected_tag_q);
  assign drs_expected_taken = taken_now(drs_expected_tag_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ndr_expected_q <= 1'b0;
      drs_expected_q <= 1'b0;
      ndr_landed_q   <= 1'b0;
      drs_landed_q   <= 1'b0;
    end else begin
      ndr_expected_q <= ndr_clear_valid;
      drs_expected_q <= drs_clear_valid;
      ndr_landed_q   <= ndr_expected_q && !ndr_expected_taken;
      drs_landed_q   <= drs_expected_q && !drs_expected_taken;
    end
  end

  always_ff @(posedge clk) begin
    ndr_expected_tag_q <= ndr_clear_tag;
    drs_expected_tag_q <= drs_clear_tag;
    ndr_landed_tag_q   <= ndr_expected_tag_q;
    drs_landed_tag_q   <= drs_expected_tag_q;
  end

  a_ndr_release_lands :
  assert property (@(posedge clk) disable iff (!rst_n) ndr_landed_q |-> !in_use[ndr_landed_tag_q])
  else $error("ak_ingress_tags: NDR release did not clear its tag");

  a_drs_release_lands :
  assert property (@(posedge clk) disable iff (!rst_n) drs_landed_q |-> !in_use[drs_landed_tag_q])
  else $error("ak_ingress_tags: DRS release did not clear its tag");

endmodule
