formal/tracker/ak_tracker_shadow.sv
formal/tracker/ak_tracker_props.sv
formal/tracker/ak_tracker_props_bind.sv
