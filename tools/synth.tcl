# Synthesis of one top: gatesyn tools/synth.tcl TOP OUT_DIR SDC SOURCES THREADS LIBERTY..

lassign $argv top out_dir sdc source_words threads
set libraries [lrange $argv 5 end]

# Sources and include folders, from file-list words (files, -f LIST, +incdir+DIR)
proc add_sources {words} {
  global sources includes
  foreach word $words {
    if {[info exists list_next]} {
      unset list_next
      set channel [open $word r]
      set text [read $channel]
      close $channel
      foreach line [split $text "\n"] {
        regsub {(//|#).*$} $line {} line
        add_sources $line
      }
    } elseif {$word eq "-f"} {
      set list_next 1
    } elseif {[string match +incdir+* $word]} {
      lappend includes {*}[lsearch -all -inline -not [split [string range $word 8 end] +] {}]
    } else {
      lappend sources $word
    }
  }
}

set sources {}
set includes {}
add_sources $source_words

set_thread_count $threads

# Libraries
foreach library $libraries {
  read_liberty $library
}

# The platform's list without ICG*, which thb_clock_gate places by hand
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}

# Design
set rtl_options [list -top $top]
foreach include [lsort -unique $includes] {
  lappend rtl_options -include $include
}
read_rtl {*}$rtl_options {*}$sources

set_reset_inputs rst_ni
set_design_rules -same_polarity
read_sdc $sdc

# Inner stages guide the equivalence check and leave the netlist as it is
synthesize -stages $out_dir/stages

# Netlist and reports
write_netlist $out_dir/$top.v
write_register_record -declared $out_dir/registers.tsv
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 30 > $out_dir/timing.rpt
report_checks -path_count 1000000 -slack_max 0 -format end > $out_dir/endpoints.rpt

# Every clock gate's enable pin, at ideal clocks, for tools/synth_check.py
set enable_pins [get_pins -hierarchical */ENA]
set channel [open $out_dir/enables.rpt w]
close $channel
if {[llength $enable_pins] > 0} {
  report_checks -to $enable_pins -path_count [llength $enable_pins] -format end > $out_dir/enables.rpt
}

# Macros and the largest arrays left in flops
set macros {}
set macro_count 0
foreach cell [get_cells *] {
  if {[get_property $cell is_macro]} {
    dict incr macros [get_property $cell ref_name]
    incr macro_count
  }
}

set flop_bits {}
set channel [open $out_dir/registers.tsv r]
while {[gets $channel line] >= 0} {
  lassign [split $line "\t"] name fate
  if {[string match #* $name] || $fate ne "kept"} {
    continue
  }
  regsub {(\[[^\]]*\])+$} $name {} array
  dict incr flop_bits $array
}
close $channel

set summary [open $out_dir/summary.rpt w]
puts $summary "top $top"
puts $summary "macros $macro_count"
dict for {name count} $macros {
  puts $summary "macro $name $count"
}
foreach {array bits} [lrange [lsort -stride 2 -index 1 -integer -decreasing $flop_bits] 0 19] {
  puts $summary "flop_array $array $bits"
}
close $summary
