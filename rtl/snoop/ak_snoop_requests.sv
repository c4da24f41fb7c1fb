// Snoop request queues of the engine, one per set of target hosts.
module ak_snoop_requests
  import ak_pkg::*;
#(
    parameter  int unsigned HOSTS      = 2,
    parameter  int unsigned DEPTH      = 4,
    localparam int unsigned TargetSets = (1 << HOSTS) - 1
) (
    input logic clk,
    input logic rst_n,

    // TRACKER
    input  logic       req_valid,
    output logic       req_ready,
    input  snoop_req_t req,

    // SLOTS
    input  logic       [HOSTS-1:0] host_room,   // a free slot and tag per host
    input  logic                   hold,        // a set invalidation takes the slots
    output logic                   take_valid,
    output snoop_req_t             take_req
);

  localparam int unsigned TurnWidth = (TargetSets > 1) ? $clog2(TargetSets) : 1;

  logic       [TargetSets-1:0] named;
  logic       [TargetSets-1:0] incoming;
  logic       [TargetSets-1:0] push;
  logic       [TargetSets-1:0] push_ready;
  logic       [TargetSets-1:0] head_valid;
  logic       [TargetSets-1:0] pop;
  snoop_req_t [TargetSets-1:0] head;
  logic       [TargetSets-1:0] candidate_valid;
  snoop_req_t [TargetSets-1:0] candidate;
  logic       [TargetSets-1:0] room;
  logic       [TargetSets-1:0] choice;
  logic       [TargetSets-1:0] pick;
  logic       [ TurnWidth-1:0] turn_q;

  // QUEUES
  // A request whose queue is empty is a candidate in the cycle it arrives,
  // which keeps the latency of a request that fits at once.
  for (genvar set = 0; set < TargetSets; set++) begin : g_set
    assign named[set]    = req.hosts[HOSTS-1:0] == HOSTS'(set + 1);
    assign incoming[set] = req_valid && named[set];

    /* verilator lint_off PINCONNECTEMPTY */
    ak_fifo #(
        .WIDTH($bits(snoop_req_t)),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push[set]),
        .push_ready(push_ready[set]),
        .push_data (req),
        .pop_valid (head_valid[set]),
        .pop_ready (pop[set]),
        .pop_data  (head[set]),
        .count     (),
        .full      (),
        .empty     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign candidate_valid[set] = head_valid[set] || incoming[set];
    assign candidate[set] = head_valid[set] ? head[set] : req;
    assign room[set] = candidate_valid[set] && (HOSTS'(set + 1) & ~host_room) == '0;
  end

  // PICK
  // One request a cycle, the first that fits counting from the set after
  // the last one taken. The choice and its request are made without the
  // set invalidation, which arrives late, and only the take is held by it.
  always_comb begin
    choice = '0;
    for (int step = TargetSets - 1; step >= 0; step--) begin
      for (int set = 0; set < TargetSets; set++) begin
        if ((int'(turn_q) + step) % TargetSets == set && room[set]) begin
          choice      = '0;
          choice[set] = 1'b1;
        end
      end
    end
  end

  assign pick = hold ? '0 : choice;

  always_comb begin
    take_req = '0;
    for (int set = 0; set < TargetSets; set++) begin
      if (choice[set]) begin
        take_req = candidate[set];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_q <= '0;
    end else begin
      for (int set = 0; set < TargetSets; set++) begin
        if (pick[set]) begin
          turn_q <= (set == TargetSets - 1) ? '0 : TurnWidth'(set + 1);
        end
      end
    end
  end

  // HANDSHAKES
  assign req_ready  = (named & ~push_ready) == '0;
  assign take_valid = pick != '0;
  assign pop        = pick & head_valid;
  assign push       = incoming & push_ready & ~(pick & ~head_valid);

endmodule
