// Assertions on the engine's snoop request queues.
module ak_snoop_requests_chk
  import ak_pkg::*;
#(
    parameter  int unsigned HOSTS      = 2,
    localparam int unsigned TargetSets = (1 << HOSTS) - 1
) (
    input logic clk,
    input logic rst_n,

    input logic                        req_valid,
    input logic                        req_ready,
    input logic       [TargetSets-1:0] named,
    input logic       [TargetSets-1:0] push_ready,
    input logic       [TargetSets-1:0] head_valid,
    input logic       [TargetSets-1:0] room,
    input logic       [TargetSets-1:0] pick,
    input logic       [     HOSTS-1:0] host_room,
    input logic                        hold,
    input logic                        take_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input snoop_req_t                  take_req     // hosts only
    /* verilator lint_on UNUSEDSIGNAL */
);

  // TAKE
  one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick))
  else $error("ak_snoop_requests: more than one request takes its slots");

  take_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid |-> !hold && (take_req.hosts[HOSTS-1:0] & ~host_room) == '0)
  else $error("ak_snoop_requests: request takes its slots without room at a target");

  no_idle_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) room != '0 && !hold |-> take_valid)
  else $error("ak_snoop_requests: a request that fits waits while none is taken");

  // A set with an empty queue can only pass on the request at the port
  new_request_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick & ~head_valid) != '0 |-> req_valid && (pick & named) != '0)
  else $error("ak_snoop_requests: request taken from an empty queue");

  // PORT
  refused_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |-> (named & push_ready) == '0)
  else $error("ak_snoop_requests: request refused while its queue has room");

endmodule
