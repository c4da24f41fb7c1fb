// Snoop filter pass requests from the tracker and their results.
interface ak_filter_if;
  import ak_pkg::*;

  logic           pass_valid;
  logic           pass_ready;
  filter_pass_t   pass;

  logic           result_valid;
  filter_result_t result;

  // Busy ways of one set, formed beside the line CAM
  logic                        busy_query_valid;
  logic [LineAddrWidth-1:0]    busy_query_line;
  logic [15:0]                 busy_ways;

  // Victim line search in the line CAM
  logic                        victim_query_valid;
  logic [LineAddrWidth-1:0]    victim_query_line;
  logic                        victim_hit;

  // Way release when an entry that holds a way retires
  logic                        release_valid;
  logic [EntryWidth-1:0]       release_entry;

  modport tracker(
      output pass_valid, output pass, input pass_ready,
      input result_valid, input result,
      input busy_query_valid, input busy_query_line, output busy_ways,
      input victim_query_valid, input victim_query_line, output victim_hit,
      output release_valid, output release_entry
  );
  modport filter(
      input pass_valid, input pass, output pass_ready,
      output result_valid, output result,
      output busy_query_valid, output busy_query_line, input busy_ways,
      output victim_query_valid, output victim_query_line, input victim_hit,
      input release_valid, input release_entry
  );
endinterface
