// Snoop requests from the tracker to the back-invalidate engine.
interface ak_snoop_if;
  import ak_pkg::*;

  logic        req_valid;
  logic        req_ready;
  snoop_req_t  req;

  logic        done_valid;
  snoop_done_t done;

  modport tracker(output req_valid, output req, input req_ready, input done_valid, input done);
  modport engine(input req_valid, input req, output req_ready, output done_valid, output done);
endinterface
