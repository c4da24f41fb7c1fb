# CLOCK
# Times are in ps, the unit of the ASAP7 standard-cell libraries.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Jitter of the clock source plus a margin for wiring that the estimate
# before placement does not see. The hold figure covers skew between this
# block and its neighbours, which share the clock.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT BUDGETS
# Every neighbour (link layer, memory controllers, accelerator, APB bridge)
# registers its outputs and samples our outputs in a register, with logic of
# its own on both sides. We give it 30% of the period on each side, which
# leaves 70% to our logic between a port and its first or last register.
set io_max_share 0.30
set input_max [expr {$io_max_share * $clock_period}]
set output_max [expr {$io_max_share * $clock_period}]

# Hold budgets. The earliest input change is a neighbour register's
# clock-to-output time at the fast corner (34 ps for the smallest ASAP7 flop
# at light load), rounded down. An output must stay stable for the receiving
# register's hold time, which a zero minimum output delay checks against our
# own clock edge.
set input_min 30
set output_min 0

# Reset is a synchronous data input. It is timed like the other inputs, so
# the router must buffer its fan-out to meet the same budget.
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# PORT ELECTRICAL
# A neighbour drives each input through a small buffer, and each output sees
# about four buffer inputs of wiring and load at the receiving block.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Wide control nets (queue pops, grants, ready) are split into buffer trees
# from synthesis on, so the timing before placement is not dominated by
# single gates driving hundreds of pins.
set_max_fanout 24 [current_design]

# EXCEPTIONS
# None. Every path of the block is a single-cycle path on clk.
