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
    input logic [     HostTagWidth-1:0] lookup_tag,
    input logic                         lookup_in_use,
    input logic                         take_valid,
    input logic                         set_valid,
    input logic [     HostTagWidth-1:0] set_tag,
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
  logic                    lookup_known;
  logic                    lookup_expected;
  logic                    set_tag_in_flight;
  logic                    ndr_tag_in_flight;
  logic                    drs_tag_in_flight;
  logic [HostTagWidth-1:0] set_tag_q;
  logic                    set_tag_q_in_flight;

  always_ff @(posedge clk) begin
    set_tag_q <= set_tag;
  end

  assign lookup_known        = !$isunknown(lookup_tag);
  assign lookup_expected     = in_flight(lookup_tag);
  assign set_tag_in_flight   = in_flight(set_tag);
  assign ndr_tag_in_flight   = in_flight(ndr_clear_tag);
  assign drs_tag_in_flight   = in_flight(drs_clear_tag);
  assign set_tag_q_in_flight = in_flight(set_tag_q);

  a_lookup_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_known |-> lookup_in_use == lookup_expected)
  else $error("ak_ingress_tags: lookup disagrees with the tags in flight");

  a_set_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |-> !set_tag_in_flight)
  else $error("ak_ingress_tags: tag taken while in flight");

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

  // The bitmap takes the tag of every message that leaves the checks. That
  // is only safe while the lookup names the same tag, so the set is exactly
  // the taken message with a free tag.
  a_take_names_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_valid == (take_valid && !lookup_in_use) && (!take_valid || set_tag == lookup_tag))
  else $error("ak_ingress_tags: set disagrees with the taken message and its lookup");

  a_set_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |=> set_tag_q_in_flight)
  else $error("ak_ingress_tags: taken tag not marked in flight");

  // RELEASE TIMING
  // Every release that does not meet a set of its tag is registered, and the
  // bitmap bit is clear one cycle later unless the tag was taken again.
  logic                    ndr_expected_q;
  logic [HostTagWidth-1:0] ndr_expected_tag_q;
  logic                    drs_expected_q;
  logic [HostTagWidth-1:0] drs_expected_tag_q;
  logic                    ndr_landed_q;
  logic [HostTagWidth-1:0] ndr_landed_tag_q;
  logic                    drs_landed_q;
  logic [HostTagWidth-1:0] drs_landed_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ndr_expected_q <= 1'b0;
      drs_expected_q <= 1'b0;
      ndr_landed_q   <= 1'b0;
      drs_landed_q   <= 1'b0;
    end else begin
      ndr_expected_q <= ndr_clear_valid && !(set_valid && set_tag == ndr_clear_tag);
      drs_expected_q <= drs_clear_valid && !(set_valid && set_tag == drs_clear_tag);
      ndr_landed_q   <= ndr_expected_q && !(set_valid && set_tag == ndr_expected_tag_q);
      drs_landed_q   <= drs_expected_q && !(set_valid && set_tag == drs_expected_tag_q);
    end
  end

  always_ff @(posedge clk) begin
    ndr_expected_tag_q <= ndr_clear_tag;
    drs_expected_tag_q <= drs_clear_tag;
    ndr_landed_tag_q   <= ndr_expected_tag_q;
    drs_landed_tag_q   <= drs_expected_tag_q;
  end

  a_ndr_release_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      ndr_release == ndr_expected_q && (!ndr_release || ndr_release_tag == ndr_expected_tag_q))
  else $error("ak_ingress_tags: NDR release not registered");

  a_drs_release_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      drs_release == drs_expected_q && (!drs_release || drs_release_tag == drs_expected_tag_q))
  else $error("ak_ingress_tags: DRS release not registered");

  a_ndr_release_lands :
  assert property (@(posedge clk) disable iff (!rst_n) ndr_landed_q |-> !in_use[ndr_landed_tag_q])
  else $error("ak_ingress_tags: NDR release did not clear its tag");

  a_drs_release_lands :
  assert property (@(posedge clk) disable iff (!rst_n) drs_landed_q |-> !in_use[drs_landed_tag_q])
  else $error("ak_ingress_tags: DRS release did not clear its tag");

endmodule
