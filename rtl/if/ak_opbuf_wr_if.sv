// Operand write into the operand buffer.
interface ak_opbuf_wr_if;
  import ak_pkg::*;

  logic                    valid;
  logic                    ready;
  logic [EntryWidth-1:0]   entry;
  logic [OperandWidth-1:0] data;

  modport client(output valid, output entry, output data, input ready);
  modport buffer(input valid, input entry, input data, output ready);
endinterface
