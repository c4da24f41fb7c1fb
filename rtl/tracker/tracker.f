rtl/tracker/ak_tracker_pkg.sv
rtl/tracker/ak_tracker_free_list.sv
rtl/tracker/ak_tracker_cam.sv
rtl/tracker/ak_tracker_entries.sv
rtl/tracker/ak_tracker_sched.sv
rtl/tracker/ak_tracker_queues.sv
rtl/tracker/ak_tracker.sv
