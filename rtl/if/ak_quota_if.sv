// Per-lane allocation permission from host isolation.
interface ak_quota_if;
  import ak_pkg::*;

  logic [NumLanes-1:0]             alloc;       // an entry was taken by the lane
  logic [NumLanes-1:0]             retire;      // an entry of the lane retired
  logic [NumLanes-1:0]             may_alloc;   // lane is below its maximum
  logic [NumLanes-1:0]             may_alloc_writeback;  // writeback reserve left

  modport tracker(output alloc, output retire, input may_alloc, input may_alloc_writeback);
  modport isolation(input alloc, input retire, output may_alloc, output may_alloc_writeback);
endinterface
