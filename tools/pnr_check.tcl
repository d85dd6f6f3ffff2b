# laypnr script for the flow's run target: sign-off checks of a routed block at every corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_1_fill.sdc
set_propagated_clock [all_clocks]

set lines {}
set failed 0

proc record {name value good} {
  upvar lines lines failed failed
  lappend lines [format "%-28s %-12s %s" $name $value [expr {$good ? "ok" : "FAIL"}]]
  if {!$good} {
    set failed 1
  }
}

# Wiring
set opens [check_wiring]
record "opens" $opens [expr {$opens == 0}]

set drc_file $::env(REPORTS_DIR)/pnr_check_drc.rpt
drt::check_drc -output_file $drc_file
set channel [open $drc_file r]
set drc_text [read $channel]
close $channel
set violations [regexp -all -line {^violation type:} $drc_text]
if {$violations == 0 && [string trim $drc_text] ne ""} {
  record "drc violations" "unparsed" 0
} else {
  record "drc violations" $violations [expr {$violations == 0}]
}

# Timing with extracted wires
if {[catch {extract_parasitics -for_timing -ext_model_file $::env(RCX_RULES)} message]} {
  record "extraction" "error" 0
  puts stderr $message
} else {
  record "extraction" "done" 1
  foreach corner $::env(CORNERS) {
    foreach {kind option} {setup -max hold -min} {
      set slack [worst_slack $option -corner $corner]
      if {$slack > 1e29} {
        record "$kind slack $corner (ps)" "not timed" 0
      } else {
        record "$kind slack $corner (ps)" [format "%.1f" $slack] [expr {$slack >= 0}]
      }
    }
  }

  # Crossing between clk and tck, bounded by set_max_delay. It is within the setup slack above
  # too, and a block with both clocks fails if either direction has no timed path.
  if {[llength [get_clocks -quiet tck]] > 0 && [llength [get_clocks -quiet clk]] > 0} {
    foreach corner $::env(CORNERS) {
      foreach {from to} {clk tck tck clk} {
        set ends [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] \
          -path_delay max -corner $corner -group_path_count 1]
        if {[llength $ends] == 0} {
          record "crossing $from to $to $corner (ps)" "not timed" 0
        } else {
          set slack [get_property [lindex $ends 0] slack]
          record "crossing $from to $to $corner (ps)" [format "%.1f" $slack] [expr {$slack >= 0}]
        }
      }
    }
  }
}

# The last line is what make pnr looks for
lappend lines [expr {$failed ? "fail" : "pass"}]
set channel [open $::env(REPORTS_DIR)/pnr_check.txt w]
puts $channel [join $lines "\n"]
close $channel
puts [join $lines "\n"]
exit $failed
