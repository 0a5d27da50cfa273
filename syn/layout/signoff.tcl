# Sign-off figures of the routed and extracted design, one line each

set report [open $::env(REPORTS_DIR)/signoff.rpt w]

# Cells and macros
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set type [[$inst getMaster] getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {$type eq "CORE"} {
    incr cells
  }
}
puts $report "cells $cells"
puts $report "macros $macros"

# Worst and total negative slack per corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $report [format "%s %s worst %.1f total %.1f" $check $corner $worst $total]
  }
}

# Ports without delays, registers without a clock, endpoints without a check
# and combinational loops, one warning line for each kind found
with_output_to_variable setup_text { check_setup -verbose }
set channel [open $::env(REPORTS_DIR)/signoff_constraints.rpt w]
puts -nonewline $channel $setup_text
close $channel
puts $report "constraints [regexp -all -line {^Warning} $setup_text]"

# Signal nets with more than one pin and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
puts $report "opens [check_wiring]"

# Design rules on the final wires
set drc_file $::env(REPORTS_DIR)/signoff_drc.rpt
drt::check_drc -output_file $drc_file
if {[file exists $drc_file]} {
  set violations 0
  set channel [open $drc_file r]
  foreach line [split [read $channel] "\n"] {
    if {[string match -nocase "*violation type*" $line]} {
      incr violations
    }
  }
  close $channel
  puts $report "drc $violations"
} else {
  puts $report "drc report missing"
}

close $report
