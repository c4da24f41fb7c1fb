// Response descriptor into egress (CMP, ERR or DRS from a data slot).
interface ak_rsp_if;
  import ak_pkg::*;

  logic valid;
  logic ready;
  rsp_t rsp;

  modport src(output valid, output rsp, input ready);
  modport dst(input valid, input rsp, output ready);
  modport monitor(input valid, input rsp, input ready);
endinterface
