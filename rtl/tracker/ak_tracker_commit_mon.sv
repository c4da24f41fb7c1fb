// Allocation order of both lanes, read by the testbench as the same-line commit order.
module ak_tracker_commit_mon
  import ak_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic       [NumLanes-1:0] alloc_fire,
    input alloc_req_t [NumLanes-1:0] alloc_req,
    input logic       [NumLanes-1:0] answered,  // writeback or eviction done at its link stage

    output logic    [NumLanes-1:0]                    commit_valid,
    output source_e [NumLanes-1:0]                    commit_source,
    output logic    [NumLanes-1:0][ HostTagWidth-1:0] commit_tag,
    output logic    [NumLanes-1:0][LineAddrWidth-1:0] commit_line
);

  logic       [NumLanes-1:0] fire_q;
  logic       [NumLanes-1:0] fire_stage_q;
  alloc_req_t [NumLanes-1:0] req_q;

  // A writeback merged into the line's active entry, or an eviction answered
  // at once, takes no place in the commit order. Both are known in the link
  // stage, two cycles after allocation, when the commit is shown.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fire_q       <= '0;
      fire_stage_q <= '0;
    end else begin
      fire_q       <= alloc_fire;
      fire_stage_q <= fire_q;
    end
  end

  assign commit_valid = fire_stage_q & ~answered;

  always_ff @(posedge clk) begin
    req_q <= alloc_req;
    for (int lane = 0; lane < NumLanes; lane++) begin
      commit_source[lane] <= req_q[lane].source;
      commit_tag[lane]    <= req_q[lane].tag;
      commit_line[lane]   <= req_q[lane].line;
    end
  end

endmodule
