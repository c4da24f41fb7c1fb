// Host tags released by egress as responses leave.
interface ak_tag_free_if;
  import ak_pkg::*;

  logic                    ndr_valid;
  logic [HostTagWidth-1:0] ndr_tag;
  logic                    drs_valid;
  logic [HostTagWidth-1:0] drs_tag;

  modport egress(output ndr_valid, output ndr_tag, output drs_valid, output drs_tag);
  modport ingress(input ndr_valid, input ndr_tag, input drs_valid, input drs_tag);
endinterface
