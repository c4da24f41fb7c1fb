// Assertions on the busy count and the tagless flag of one host's snoop tags.
module ak_snoop_host_tags_chk
  import ak_pkg::*, ak_snoop_pkg::*;
#(
    parameter int unsigned BUSY_WIDTH = 9
) (
    input logic clk,
    input logic rst_n,

    input tag_state_e [NumSnoopTags-1:0] state,
    input logic       [  BUSY_WIDTH-1:0] busy,
    input logic                          offer_valid,
    input logic                          tagless,
    input logic                          take
);

  logic [BUSY_WIDTH-1:0] busy_in_table;
  logic [BUSY_WIDTH-1:0] free_in_table;

  // TABLE COUNTS
  always_comb begin
    busy_in_table = '0;
    free_in_table = '0;
    for (int tag = 0; tag < NumSnoopTags; tag++) begin
      busy_in_table = busy_in_table + BUSY_WIDTH'(state[tag] == TagBusy);
      free_in_table = free_in_table + BUSY_WIDTH'(state[tag] == TagFree);
    end
  end

  busy_counted :
  assert property (@(posedge clk) disable iff (!rst_n) busy == busy_in_table)
  else $error("ak_snoop_host_tags: %0d tags counted busy, %0d in the table", busy, busy_in_table);

  free_offered :
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid == (free_in_table != '0))
  else $error("ak_snoop_host_tags: free list disagrees with the %0d free tags", free_in_table);

  tagless_take_when_none_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !offer_valid |-> free_in_table == '0 && busy_in_table == '0)
  else
    $error(
        "ak_snoop_host_tags: tagless take with %0d tags free and %0d busy",
        free_in_table,
        busy_in_table
    );

  tagless_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      tagless == (free_in_table == '0 && busy_in_table == '0))
  else $error("ak_snoop_host_tags: tagless flag disagrees with the tag table");

endmodule
