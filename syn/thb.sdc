# Constraints for every synthesis top (units and thb_top), in ps

set clock_port clk_i
set clock_period 1876

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Port budgets
#
# A port between two units sits on a path from a flop in one unit to a flop in
# the other, and the two sides of it must add up to one cycle with room for
# what lies between the units. We allow 50 ps of skew between the clock trees
# of two units, which are built apart, and 100 ps for the wire across the block
# and the glue in thb_top (the background arbiter, the block-table source mux,
# the enables). Each side therefore counts 1,013 ps for the other, half of
# 1,876 + 150, and keeps 863 ps for its own logic. A path straight through a
# unit from one such port to another has no time left at all, so it needs a
# flop on the way.
#
# For hold a unit assumes that an input from another unit may change at the
# edge (0 ps), and in turn holds its outputs for the 50 ps of skew.
set internal_input_max 1013
set internal_output_max 1013
set internal_input_min 0
set internal_output_min -50

# The block's own ports face the NVMe command engine, the compressor, the DRAM
# controller, the flash sequencers and the APB bridge. These neighbours take
# 40% of the cycle (750 ps) on their side, which includes the wire to us, and
# leave us 1,126 ps. Their flops change no earlier than a fast-corner
# clock-to-Q (30 ps) after the edge, and ours must hold 10 ps for theirs.
set block_input_max 750
set block_output_max 750
set block_input_min 30
set block_output_min -10

# Ports of the block by top module. A unit's port that has the name of a port
# of thb_top is wired to it. test_en_i is static in operation and counts as a
# port of the block everywhere.
set design [current_design]
if {![catch {get_name $design} name]} {
  set design $name
}
set block_port_names {
  thb_fe {xlt_* rel_valid_i rel_ready_o rel_tag_i* csz_*}
  thb_axi_master {m_axi_*}
  thb_flash {flash_cmd_* flash_cpl_*}
  thb_regs {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i* prdata_o* pready_o
    pslverr_o irq_o}
}
set data_inputs [all_inputs -no_clocks]
if {$design eq "thb_top"} {
  set block_inputs $data_inputs
  set block_outputs [all_outputs]
} else {
  set block_patterns {test_en_i}
  if {[dict exists $block_port_names $design]} {
    lappend block_patterns {*}[dict get $block_port_names $design]
  }
  set block_inputs [get_ports -quiet -filter "direction == input" $block_patterns]
  set block_outputs [get_ports -quiet -filter "direction == output" $block_patterns]
}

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

# Every port takes the budget between units first, and the block's own ports
# then replace it with theirs.
set_input_delay -max $internal_input_max {*}$port_clock $data_inputs
set_input_delay -min $internal_input_min {*}$port_clock $data_inputs
set_output_delay -max $internal_output_max {*}$port_clock [all_outputs]
set_output_delay -min $internal_output_min {*}$port_clock [all_outputs]
if {[llength $block_inputs]} {
  set_input_delay -max $block_input_max {*}$port_clock $block_inputs
  set_input_delay -min $block_input_min {*}$port_clock $block_inputs
}
if {[llength $block_outputs]} {
  set_output_delay -max $block_output_max {*}$port_clock $block_outputs
  set_output_delay -min $block_output_min {*}$port_clock $block_outputs
}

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
