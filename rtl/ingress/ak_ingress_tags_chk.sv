// Assertions bound into ak_ingress_tags.
module ak_ingress_tags_chk
  import ak_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic [(1<<HostTagWidth)-1:0] in_use,
    input logic                         set_valid,
    input logic [     HostTagWidth-1:0] set_tag,
    input logic                         ndr_clear_valid,
    input logic [     HostTagWidth-1:0] ndr_clear_tag,
    input logic                         drs_clear_valid,
    input logic [     HostTagWidth-1:0] drs_clear_tag
);

  a_set_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |-> !in_use[set_tag])
  else $error("ak_ingress_tags: tag taken while in flight");

  a_ndr_clear_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) ndr_clear_valid |-> in_use[ndr_clear_tag])
  else $error("ak_ingress_tags: NDR released a tag that was not in flight");

  a_drs_clear_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) drs_clear_valid |-> in_use[drs_clear_tag])
  else $error("ak_ingress_tags: DRS released a tag that was not in flight");

  a_one_release_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ndr_clear_valid && drs_clear_valid |-> ndr_clear_tag != drs_clear_tag)
  else $error("ak_ingress_tags: one tag released on NDR and DRS together");

  a_set_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |=> in_use[$past(set_tag)])
  else $error("ak_ingress_tags: taken tag not marked in flight");

endmodule
