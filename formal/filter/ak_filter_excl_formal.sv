// One pass of the snoop filter keeps at most one exclusive holder per line.
module ak_filter_excl_formal
  import ak_pkg::*, ak_filter_pkg::*;
#(
    parameter  int unsigned FILTER_SETS = 64,
    localparam int unsigned TagWidth    = tag_width(FILTER_SETS),
    localparam int unsigned SetBits     = set_bits(FILTER_SETS)
) (
    input logic                                          clk,
    input filter_pass_t                                  pass,
    input logic         [  NumHosts-1:0][FilterWays-1:0] way_mask,
    input logic         [FilterWays-1:0]                 shared_way_mask,
    input logic         [FilterWays-1:0][  TagWidth-1:0] tags,
    input logic         [FilterWays-1:0][  NumHosts-1:0] presence,
    input logic         [FilterWays-1:0]                 exclusive,
    input logic         [  LruWidth-1:0]                 lru,
    input logic         [FilterWays-1:0]                 busy_ways
);

  pass_status_e                      status;
  logic         [      NumHosts-1:0] snoop_hosts;
  logic         [      NumHosts-1:0] snoop_excl;
  grant_state_e                      grant;
  logic                              holds_way;
  logic         [FilterWayWidth-1:0] way;
  logic                              requester_excl;
  logic                              held;
  logic         [FilterWayWidth-1:0] victim_way;
  logic         [      TagWidth-1:0] victim_tag;
  logic                              update;
  logic                              allocate;
  logic         [      NumHosts-1:0] new_presence;
  logic                              new_exclusive;
  logic         [      LruWidth-1:0] lru_next;
  logic                              changed;

  ak_filter_decide #(
      .FILTER_SETS(FILTER_SETS)
  ) u_decide (
      .pass           (pass),
      .way_mask       (way_mask),
      .shared_way_mask(shared_way_mask),
      .tags           (tags),
      .presence       (presence),
      .exclusive      (exclusive),
      .lru            (lru),
      .busy_ways      (busy_ways),
      .status         (status),
      .snoop_hosts    (snoop_hosts),
      .snoop_excl     (snoop_excl),
      .grant          (grant),
      .holds_way      (holds_way),
      .way            (way),
      .requester_excl (requester_excl),
      .held           (held),
      .victim_way     (victim_way),
      .victim_tag     (victim_tag),
      .update         (update),
      .allocate       (allocate),
      .new_presence   (new_presence),
      .new_exclusive  (new_exclusive),
      .lru_next       (lru_next),
      .changed        (changed)
  );

  // SET AFTER THE PASS
  // The filter writes the decided way back before the next pass of the set
  // reads it, so the set below is what the next pass sees.
  logic [FilterWays-1:0][NumHosts-1:0] next_presence;
  logic [FilterWays-1:0]               next_exclusive;
  logic [FilterWays-1:0][TagWidth-1:0] next_tags;

  always_comb begin
    for (int index = 0; index < FilterWays; index++) begin
      logic written;
      written = update && way == FilterWayWidth'(index);
      next_presence[index] = written ? new_presence : presence[index];
      next_exclusive[index] = written ? new_exclusive : exclusive[index];
      next_tags[index]      = (allocate && way == FilterWayWidth'(index)) ?
          pass.line[LineAddrWidth-1:SetBits] : tags[index];
    end
  end

  // A set is sound when no line sits in two ways and an exclusive way has
  // exactly one holder. A tag is written only by an allocation, so a line
  // stays in one way as long as no allocation finds it already there.
  function automatic logic exclusive_alone(logic [FilterWays-1:0][NumHosts-1:0] held_by,
                                           logic [FilterWays-1:0] excl);
    logic result;
    result = 1'b1;
    for (int index = 0; index < FilterWays; index++) begin
      if (excl[index] && (held_by[index] & (held_by[index] - 1'b1)) != '0) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  function automatic logic unique_lines(logic [FilterWays-1:0][NumHosts-1:0] held_by,
                                        logic [FilterWays-1:0][TagWidth-1:0] tag);
    logic result;
    result = 1'b1;
    for (int index = 0; index < FilterWays; index++) begin
      for (int other = index + 1; other < FilterWays; other++) begin
        if (held_by[index] != '0 && held_by[other] != '0 && tag[index] == tag[other]) begin
          result = 1'b0;
        end
      end
    end
    return result;
  endfunction

  // The proof engine wants one register, so the checks start in step 1.
  logic checked_q = 1'b0;

  always_ff @(posedge clk) begin
    checked_q <= 1'b1;
  end

  always_comb begin
    if (checked_q) begin
      assume (exclusive_alone(presence, exclusive) && unique_lines(presence, tags));
      assume (pass.source inside {SrcHost0, SrcHost1, SrcInternal});
      one_exclusive_holder : assert (exclusive_alone(next_presence, next_exclusive));
      allocate_only_new_line : assert (!allocate || presence_of_line() == '0);
      exclusive_snoop_single : assert ((snoop_excl & (snoop_excl - 1'b1)) == '0);
      exclusive_snoop_targeted : assert ((snoop_excl & ~snoop_hosts) == '0);
      exclusive_grant_alone :
      assert (grant != GrantE || status != PassDone || snoop_hosts == (
        presence_of_line() & ~requester_of(
          pass.source
      )));
    end
  end

  function automatic logic [NumHosts-1:0] presence_of_line();
    logic [NumHosts-1:0] result;
    result = '0;
    for (int index = 0; index < FilterWays; index++) begin
      if (presence[index] != '0 && tags[index] == pass.line[LineAddrWidth-1:SetBits]) begin
        result = result | presence[index];
      end
    end
    return result;
  endfunction

  function automatic logic [NumHosts-1:0] requester_of(source_e source);
    logic [NumHosts-1:0] result;
    for (int index = 0; index < NumHosts; index++) begin
      result[index] = source == source_e'(index);
    end
    return result;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{holds_way, requester_excl, held, victim_way, victim_tag, lru_next,
                            changed};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
