// Snoop filter passes from the tracker's bank queues, their results and busy-way queries.
interface ak_filter_if;
  import ak_pkg::*;

  // One pass port per bank, fed from the tracker's pass queue of that bank
  logic         [FilterBanks-1:0] pass_valid;
  logic         [FilterBanks-1:0] pass_ready;
  filter_pass_t [FilterBanks-1:0] pass;

  // Results, at most two a cycle, never refused
  logic           [FilterResultPorts-1:0]                    result_valid;
  filter_result_t [FilterResultPorts-1:0]                    result;
  logic           [FilterResultPorts-1:0][LineAddrWidth-1:0] result_line;    // line of the pass
  source_e        [FilterResultPorts-1:0]                    result_source;  // requester of the pass

  // Busy ways of a set, answered in the same cycle from registered tracker state
  logic [FilterResultPorts-1:0]                        busy_query_valid;
  logic [FilterResultPorts-1:0][FilterSetWidthMax-1:0] busy_query_set;
  logic [FilterResultPorts-1:0][       FilterWays-1:0] busy_ways;

  // Filter cleared after reset
  logic init_done;

  modport tracker(
      output pass_valid, output pass, input pass_ready,
      input result_valid, input result,
      input busy_query_valid, input busy_query_set, output busy_ways,
      input init_done
  );
  modport filter(
      input pass_valid, input pass, output pass_ready,
      output result_valid, output result, output result_line, output result_source,
      output busy_query_valid, output busy_query_set, input busy_ways,
      output init_done
  );
  // The back-invalidate engine watches the results for exclusive grants
  modport engine(
      input result_valid, input result, input result_line, input result_source
  );
endinterface
