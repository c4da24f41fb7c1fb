rtl/tracker/ak_tracker_chk.sv
rtl/tracker/ak_tracker_fields_chk.sv
rtl/tracker/ak_tracker_slot_chk.sv
rtl/tracker/ak_tracker_commit_mon.sv
rtl/tracker/ak_tracker_bind.sv
