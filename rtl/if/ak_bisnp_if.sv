// Back-invalidate snoop from the engine into one host's egress.
interface ak_bisnp_if;
  import ak_pkg::*;

  logic   valid;
  logic   ready;
  bisnp_t snp;
  logic   sent;  // the snoop left on the link, its timeout starts

  modport engine(output valid, output snp, input ready, input sent);
  modport egress(input valid, input snp, output ready, output sent);
endinterface
