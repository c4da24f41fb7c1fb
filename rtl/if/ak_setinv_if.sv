// Set invalidation from the snoop filter to the back-invalidate engine.
interface ak_setinv_if;
  import ak_pkg::*;

  logic                            req_valid;
  logic                            req_ready;
  setinv_req_t                     req;

  // Every host answered INV_SET or timed out; timed-out hosts are dropped
  logic                            done_valid;
  logic        [SetInvIdWidth-1:0] done_id;
  logic        [     NumHosts-1:0] done_timed_out;

  // Accepted set invalidations whose set is still locked, by id
  logic        [   SetInvLive-1:0] held;

  modport filter(
      output req_valid,
      output req,
      input req_ready,
      input done_valid,
      input done_id,
      input done_timed_out,
      output held
  );
  modport engine(
      input req_valid,
      input req,
      output req_ready,
      output done_valid,
      output done_id,
      output done_timed_out,
      input held
  );
endinterface
