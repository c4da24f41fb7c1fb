// Old value of an atomic into egress.
interface ak_amo_rsp_if;
  import ak_pkg::*;

  logic     valid;
  logic     ready;
  amo_rsp_t rsp;

  modport src(output valid, output rsp, input ready);
  modport dst(input valid, input rsp, output ready);
  modport monitor(input valid, input rsp, input ready);
endinterface
