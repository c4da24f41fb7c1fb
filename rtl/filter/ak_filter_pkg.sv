// Geometry, lock states and pseudo-LRU functions of the snoop filter.
package ak_filter_pkg;

  import ak_pkg::*;

  // LANES AND TABLES
  localparam int unsigned NumPassLanes = FilterResultPorts;
  localparam int unsigned StagesInFlight = 3;  // read, decide and write stages of a lane
  localparam int unsigned LockEntries = SetInvLive;
  localparam int unsigned LruWidth = FilterWays - 1;
  localparam int unsigned PollLane = 1;  // busy port shared with the set invalidation

  // WAY WORD
  // A way holds {check, tag, exclusive, presence}. The check bits cover the
  // low part, and the ways sit from bit 0 of the set word with the LRU field
  // above the last way.
  localparam int unsigned PresenceLsb = 0;
  localparam int unsigned ExclusiveBit = NumHosts;
  localparam int unsigned TagLsb = NumHosts + 1;

  function automatic int unsigned set_bits(int unsigned sets);
    return $clog2(sets);
  endfunction

  function automatic int unsigned tag_width(int unsigned sets);
    return LineAddrWidth - set_bits(sets);
  endfunction

  function automatic int unsigned way_data_width(int unsigned sets);
    return tag_width(sets) + NumHosts + 1;
  endfunction

  function automatic int unsigned way_width(int unsigned sets);
    return way_data_width(sets) + ak_secded_pkg::check_width(way_data_width(sets));
  endfunction

  function automatic int unsigned set_word_width(int unsigned sets);
    return FilterWays * way_width(sets) + LruWidth;
  endfunction

  // SET INVALIDATION STATES
  typedef enum logic [2:0] {
    LockIdle  = 3'd0,
    LockDrain = 3'd1,  // waiting for the busy ways of the set to clear
    LockReady = 3'd2,  // waiting for the engine
    LockSend  = 3'd3,
    LockWait  = 3'd4,  // INV_SET out, waiting for done
    LockClear = 3'd5   // waiting for a write slot on the bank
  } lock_state_e;

  // TREE PSEUDO-LRU
  // Node n of the tree is bit n of the LRU field, numbered root first
  // (children of n are 2n+1 and 2n+2). A node at 0 points the next victim at
  // its lower half of the ways, at 1 at its upper half. Both functions are
  // written per node and per way, so they unroll into parallel logic.
  function automatic logic [LruWidth-1:0] lru_touch(logic [LruWidth-1:0] lru,
                                                    logic [FilterWayWidth-1:0] way);
    logic [LruWidth-1:0] result;
    result = lru;
    for (int level = 0; level < FilterWayWidth; level++) begin
      for (int index = 0; index < (1 << level); index++) begin
        if ((int'(way) >> (FilterWayWidth - level)) == index) begin
          result[(1<<level)-1+index] = !way[FilterWayWidth-1-level];
        end
      end
    end
    return result;
  endfunction

  // The walk follows each node unless the half it points at holds no
  // candidate, in which case it takes the other half. The result is one-hot.
  function automatic logic [FilterWays-1:0] lru_victim(logic [LruWidth-1:0] lru,
                                                       logic [FilterWays-1:0] candidates);
    logic [LruWidth+FilterWays-1:0] any_below;
    logic [LruWidth-1:0] go_upper;
    logic [FilterWays-1:0] victim;
    int node;
    int upper;
    any_below[LruWidth+:FilterWays] = candidates;
    for (int index = LruWidth - 1; index >= 0; index--) begin
      any_below[index] = any_below[2*index+1] || any_below[2*index+2];
    end
    for (int index = 0; index < LruWidth; index++) begin
      go_upper[index] = lru[index] ? any_below[2*index+2] : !any_below[2*index+1];
    end
    for (int way = 0; way < FilterWays; way++) begin
      victim[way] = 1'b1;
      node = 0;
      for (int level = 0; level < FilterWayWidth; level++) begin
        upper = (way >> (FilterWayWidth - 1 - level)) & 1;
        victim[way] = victim[way] && (go_upper[node] == upper[0]);
        node = 2 * node + 1 + upper;
      end
    end
    return victim;
  endfunction

endpackage
