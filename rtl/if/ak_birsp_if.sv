// Snoop response from one host's ingress into the back-invalidate engine.
interface ak_birsp_if;
  import ak_pkg::*;

  logic   valid;
  logic   ready;
  birsp_t rsp;

  modport ingress(output valid, output rsp, input ready);
  modport engine(input valid, input rsp, output ready);
endinterface
