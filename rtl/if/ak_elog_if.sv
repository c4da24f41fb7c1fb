// Error report into the error log.
interface ak_elog_if;
  import ak_pkg::*;

  logic        valid;
  logic        ready;
  elog_entry_t entry;
  logic        lost;  // the source had to drop a report, counted as overflow

  modport src(output valid, output entry, output lost, input ready);
  modport log(input valid, input entry, input lost, output ready);
endinterface
