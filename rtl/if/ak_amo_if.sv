// Atomic issue from the tracker and completion from the atomic unit.
interface ak_amo_if;
  import ak_pkg::*;

  logic       issue_valid;
  logic       issue_ready;
  amo_issue_t issue;

  logic       done_valid;
  amo_done_t  done;

  modport tracker(output issue_valid, output issue, input issue_ready, input done_valid, input done);
  modport unit(input issue_valid, input issue, output issue_ready, output done_valid, output done);
endinterface
