// Memory command from the tracker to one channel of the memory interface.
interface ak_mem_cmd_if;
  import ak_pkg::*;

  logic                     valid;
  logic                     ready;
  logic [EntryWidth-1:0]    entry;
  logic [LineAddrWidth-1:0] line;
  logic                     poison;  // writes only: store the line poisoned

  modport tracker(output valid, output entry, output line, output poison, input ready);
  modport channel(input valid, input entry, input line, input poison, output ready);
endinterface
