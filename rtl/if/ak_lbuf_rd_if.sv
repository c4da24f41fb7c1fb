// Line read from a data slot; data returns the cycle after the accepted request.
interface ak_lbuf_rd_if;
  import ak_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  logic [EntryWidth-1:0] req_entry;
  logic                  rsp_valid;
  logic [LineWidth-1:0]  rsp_data;

  modport client(output req_valid, output req_entry, input req_ready, input rsp_valid, input rsp_data);
  modport buffer(input req_valid, input req_entry, output req_ready, output rsp_valid, output rsp_data);
endinterface
