rtl/tracker/ak_tracker_pkg.sv
rtl/tracker/ak_tracker_free_list.sv
rtl/tracker/ak_tracker_alloc.sv
rtl/tracker/ak_tracker_cam.sv
rtl/tracker/ak_tracker_entries.sv
rtl/tracker/ak_tracker_merge_stage.sv
rtl/tracker/ak_tracker_coherence.sv
rtl/tracker/ak_tracker_writeback.sv
rtl/tracker/ak_tracker_park.sv
rtl/tracker/ak_tracker_pass.sv
rtl/tracker/ak_tracker_sched.sv
rtl/tracker/ak_tracker_steps.sv
rtl/tracker/ak_tracker_queues.sv
rtl/tracker/ak_tracker_issue.sv
rtl/tracker/ak_tracker_elog.sv
rtl/tracker/ak_tracker_bias_lists.sv
rtl/tracker/ak_tracker_bias.sv
rtl/tracker/ak_tracker_intake.sv
rtl/tracker/ak_tracker_output.sv
rtl/tracker/ak_tracker.sv
