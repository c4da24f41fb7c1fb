// Lane request into tracker allocation, and the slot fill that follows it.
interface ak_alloc_if;
  import ak_pkg::*;

  logic                  valid;
  logic                  ready;
  alloc_req_t            req;
  logic [EntryWidth-1:0] entry;  // entry the next handshake takes, valid with ready

  // Slot fill done: line data or operand of the entry is in its buffer
  logic                  fill_valid;
  logic [EntryWidth-1:0] fill_entry;

  modport lane(output valid, output req, input ready, input entry, output fill_valid, output fill_entry);
  modport tracker(input valid, input req, output ready, output entry, input fill_valid, input fill_entry);
  modport monitor(input valid, input req, input ready, input entry, input fill_valid, input fill_entry);
endinterface
