// Operand read; the single read port never refuses, data follows one cycle later.
interface ak_opbuf_rd_if;
  import ak_pkg::*;

  logic                    req_valid;
  logic [EntryWidth-1:0]   req_entry;
  logic [OperandWidth-1:0] rsp_data;

  modport client(output req_valid, output req_entry, input rsp_data);
  modport buffer(input req_valid, input req_entry, output rsp_data);
endinterface
