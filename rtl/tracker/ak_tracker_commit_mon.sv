// Allocation order of both lanes, read by the testbench as the same-line commit order.
module ak_tracker_commit_mon
  import ak_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic       [NumLanes-1:0] alloc_fire,
    input alloc_req_t [NumLanes-1:0] alloc_req,

    output logic    [NumLanes-1:0]                    commit_valid,
    output source_e [NumLanes-1:0]                    commit_source,
    output logic    [NumLanes-1:0][ HostTagWidth-1:0] commit_tag,
    output logic    [NumLanes-1:0][LineAddrWidth-1:0] commit_line
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_valid <= '0;
    end else begin
      commit_valid <= alloc_fire;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      commit_source[lane] <= alloc_req[lane].source;
      commit_tag[lane]    <= alloc_req[lane].tag;
      commit_line[lane]   <= alloc_req[lane].line;
    end
  end

endmodule
