// Full-line write into a line data buffer slot.
interface ak_lbuf_wr_if;
  import ak_pkg::*;

  logic                  valid;
  logic                  ready;
  logic [EntryWidth-1:0] entry;
  logic [LineWidth-1:0]  data;

  modport client(output valid, output entry, output data, input ready);
  modport buffer(input valid, input entry, input data, output ready);
endinterface
