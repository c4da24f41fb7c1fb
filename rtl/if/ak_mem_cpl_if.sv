// Completions of one memory channel back to the tracker.
interface ak_mem_cpl_if;
  import ak_pkg::*;

  logic                  rd_valid;   // read data is in the slot
  logic [EntryWidth-1:0] rd_entry;
  logic                  rd_poison;  // RUSER, SLVERR or DECERR
  logic                  rd_error;   // SLVERR or DECERR
  logic                  wr_valid;
  logic [EntryWidth-1:0] wr_entry;
  logic                  wr_error;

  modport channel(output rd_valid, output rd_entry, output rd_poison, output rd_error, output wr_valid, output wr_entry, output wr_error);
  modport tracker(input rd_valid, input rd_entry, input rd_poison, input rd_error, input wr_valid, input wr_entry, input wr_error);
endinterface
