# Constraints for every synthesis top (units and thb_top), in ps

set clock_port clk_i
set clock_period 1876

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Port budget
#
# Every port is taken to face a flop in the neighbouring block. An input may
# arrive 40% into the cycle (750 ps), which leaves the neighbour its
# clock-to-Q, a few gates and the wire. An output must settle 40% before the
# next edge for the same reason. Logic between a port and a flop therefore
# gets 1,126 ps and a path straight through from input to output gets 376 ps.
# The minimum delays are the fast-corner clock-to-Q of a flop (30 ps) on
# inputs and a 10 ps hold at the receiving flop on outputs.
set port_share 0.4
set input_max [expr {round($port_share * $clock_period)}]
set output_max [expr {round($port_share * $clock_period)}]
set input_min 30
set output_min -10

set data_inputs [all_inputs -no_clocks]

# Synthesis counts port delays from a virtual clock of the same period, that
# is from the edge at our registers, which the neighbours' flops share. In
# layout a virtual clock would carry one latency for both corners, while the
# tree at the slow corner is about twice as deep as at the fast one. So the
# layout's config sets THB_PORTS_AT_TREE, and the delays then count from the
# clock at one of our own registers, corner by corner. Before the tree is
# built the two are the same.
if {[info exists ::env(THB_PORTS_AT_TREE)]} {
  set port_clock [list -clock clk -reference_pin \
      [lindex [all_registers -edge_triggered -clock_pins] 0]]
} else {
  create_clock -name clk_ports -period $clock_period
  set port_clock [list -clock clk_ports]
}

set_input_delay -max $input_max {*}$port_clock $data_inputs
set_input_delay -min $input_min {*}$port_clock $data_inputs
set_output_delay -max $output_max {*}$port_clock [all_outputs]
set_output_delay -min $output_min {*}$port_clock [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 1.0 [all_outputs]

# Reset
#
# The asynchronous clear pins are not timed before placement. A unit takes
# rst_ni straight to them, and the top takes the output of its reset
# synchronizer, and either net is unbuffered until layout builds its tree, so
# recovery and removal would only measure the missing tree. Layout times them.
# rst_ni is still timed where it meets data pins.
set_false_path -to [all_registers -async_pins]
