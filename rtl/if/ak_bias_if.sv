// Bias lookups at allocation and page locks between tracker and bias unit.
interface ak_bias_if;
  import ak_pkg::*;

  // One lookup port per lane
  logic [NumLanes-1:0]                      lookup_valid;
  logic [NumLanes-1:0][PageAddrWidth-1:0]   lookup_page;
  bias_lookup_e [NumLanes-1:0]              lookup_result;

  // Request for a device-to-host flip from a cacheable read
  logic                     flip_req_valid;
  logic                     flip_req_ready;
  logic [PageAddrWidth-1:0] flip_req_page;

  // Hot-page detector feed
  logic [NumLanes-1:0]                      atomic_valid;
  logic [NumLanes-1:0][PageAddrWidth-1:0]   atomic_page;

  // Drain of linked entries on the flipping page
  logic                     drain_query_valid;
  logic [PageAddrWidth-1:0] drain_query_page;
  logic                     drain_busy;

  // Unlock: waiters on this page are linked in order
  logic                     unlock_valid;
  logic [PageAddrWidth-1:0] unlock_page;
  logic                     unlock_ready;

  modport tracker(
      output lookup_valid, output lookup_page, input lookup_result,
      output flip_req_valid, output flip_req_page, input flip_req_ready,
      output atomic_valid, output atomic_page,
      input drain_query_valid, input drain_query_page, output drain_busy,
      input unlock_valid, input unlock_page, output unlock_ready
  );
  modport bias(
      input lookup_valid, input lookup_page, output lookup_result,
      input flip_req_valid, input flip_req_page, output flip_req_ready,
      input atomic_valid, input atomic_page,
      output drain_query_valid, output drain_query_page, input drain_busy,
      output unlock_valid, output unlock_page, input unlock_ready
  );
endinterface
