// Assertions on the expiry registers of the snoop response and timeout stage.
module ak_snoop_resolve_chk
  import ak_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TIMER
    input logic                      expired_valid,
    input logic                      expired_answered,
    input logic [SnoopSlotWidth-1:0] expired_slot,
    input logic [     MaxSnoops-1:0] running,

    // EXPIRY READ
    input logic                      check_live,
    input logic [ SnoopTagWidth-1:0] check_tag,
    input logic                      check_set,
    input logic [ LineAddrWidth-1:0] check_line,
    input logic [    EntryWidth-1:0] check_entry,
    input logic                      check_pair,
    input logic [SnoopSlotWidth-1:0] check_partner,
    input logic                      check_partner_done,
    input logic                      check_dirty,
    input logic                      check_poison,
    input logic                      check_timed_out,

    // SLOT TABLE
    input logic [MaxSnoops-1:0][ SnoopTagWidth-1:0] slot_tag,
    input logic [MaxSnoops-1:0]                     slot_set,
    input logic [MaxSnoops-1:0][ LineAddrWidth-1:0] slot_line,
    input logic [MaxSnoops-1:0][    EntryWidth-1:0] slot_entry,
    input logic [MaxSnoops-1:0]                     slot_pair,
    input logic [MaxSnoops-1:0][SnoopSlotWidth-1:0] slot_partner,
    input logic [MaxSnoops-1:0]                     slot_partner_done,
    input logic [MaxSnoops-1:0]                     slot_dirty,
    input logic [MaxSnoops-1:0]                     slot_poison,
    input logic [MaxSnoops-1:0]                     slot_timed_out
);

  logic check_same;

  // EXPIRY READ
  // The registers read when the timer compared the slot must agree with the
  // slot table when the timeout is judged.
  assign check_same = {
    check_tag,
    check_set,
    check_line,
    check_entry,
    check_pair,
    check_partner,
    check_partner_done,
    check_dirty,
    check_poison,
    check_timed_out
  } == {
    slot_tag[expired_slot],
    slot_set[expired_slot],
    slot_line[expired_slot],
    slot_entry[expired_slot],
    slot_pair[expired_slot],
    slot_partner[expired_slot],
    slot_partner_done[expired_slot],
    slot_dirty[expired_slot],
    slot_poison[expired_slot],
    slot_timed_out[expired_slot]
  };

  expiry_live_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      expired_valid && !expired_answered |-> check_live == running[expired_slot])
  else $error("ak_snoop_resolve: expired slot read early disagrees on whether it is live");

  expiry_fields_read :
  assert property (@(posedge clk) disable iff (!rst_n) expired_valid && check_live |-> check_same)
  else $error("ak_snoop_resolve: expired slot read early differs from the slot table");

endmodule
