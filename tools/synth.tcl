# gatesyn script: synthesize one block at the slow corner and write its timing summary

proc usage_error {text} {
  puts stderr "synth.tcl: $text"
  exit 2
}

# Arguments
set options(-reset) {}
set options(-param) {}
set sources {}
set index 0
while {$index < [llength $argv]} {
  set word [lindex $argv $index]
  if {$word eq "--"} {
    set sources [lrange $argv [expr {$index + 1}] end]
    break
  }
  if {$index + 1 >= [llength $argv]} {
    usage_error "no value after $word"
  }
  set value [lindex $argv [expr {$index + 1}]]
  switch -- $word {
    -reset -
    -param {
      lappend options($word) $value
    }
    -top - -name - -out - -libs - -lefs - -dont_use - -sdc - -threads {
      set options($word) $value
    }
    default {
      usage_error "unknown option $word"
    }
  }
  incr index 2
}
foreach key {-top -name -out -libs -lefs -dont_use -sdc -threads} {
  if {![info exists options($key)]} {
    usage_error "missing $key"
  }
}
if {[llength $options(-libs)] == 0} {
  usage_error "no cell libraries"
}

set top $options(-top)
set out $options(-out)
file mkdir $out

# Libraries and layers. The macro libraries must follow the cell libraries in -libs, because
# the first library read sets the time unit.
foreach library $options(-libs) {
  read_liberty $library
}
foreach lef $options(-lefs) {
  read_lef $lef
}
set_dont_use $options(-dont_use)
set_thread_count $options(-threads)

# Design, from the words of the .f file lists
set include_dirs {}
set files {}
foreach word $sources {
  if {[string match "+incdir+*" $word]} {
    foreach dir [split [string range $word 8 end] +] {
      if {$dir ne ""} {
        lappend include_dirs $dir
      }
    }
  } elseif {[string match "+*" $word] || [string match "-*" $word]} {
    usage_error "unexpected source word $word"
  } else {
    lappend files $word
  }
}
if {[llength $files] == 0} {
  usage_error "no source files"
}
set read_options [list -top $top -define VDL_RAM_MACROS]
foreach dir $include_dirs {
  lappend read_options -include $dir
}
foreach parameter $options(-param) {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}$files
if {[llength $options(-reset)] > 0} {
  set_reset_inputs $options(-reset)
}

read_sdc $options(-sdc)
synthesize

write_netlist $out/netlist.v
report_results > $out/results.txt
report_estimate -path_count 3 > $out/estimate.txt
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.txt

# Summary
proc read_lines {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return [split $text "\n"]
}

proc fail {text} {
  puts stderr "synth.tcl: $text"
  exit 1
}

set results {}
foreach line [read_lines $out/results.txt] {
  if {[regexp {^(cells|registers|area) ([0-9.]+)$} $line -> key value]} {
    dict set results $key $value
  }
}
foreach key {cells registers area} {
  if {![dict exists $results $key]} {
    fail "no $key line in $out/results.txt"
  }
}

set macro_count 0
set macro_area 0.0
set macro_kinds {}
foreach cell [get_cells -filter {is_macro == true} *] {
  incr macro_count
  set macro_area [expr {$macro_area + [get_property $cell area]}]
  dict incr macro_kinds [get_property $cell ref_name]
}

# The estimate lists the latest paths of each kind (port or register to port or register),
# timed with estimated wires and the buffers that layout will add. Depth counts the cells of
# the netlist on a path after its start, leaving out buffers left to layout.
set paths {}
set path {}
set section head
set row_pattern {^ +-?[0-9.]+ +-?[0-9.]+ +-?[0-9.]+ +[0-9]+ +(\S+) \((.*)\)$}
set path_pattern {^Path from (.+) to (.+): starts at -?[0-9.]+, arrives at -?[0-9.]+, is needed at -?[0-9.]+, slack (-?[0-9.]+)$}
set line_number 0
foreach line [read_lines $out/estimate.txt] {
  incr line_number
  if {[regexp $path_pattern $line -> start end slack]} {
    if {[dict size $path] > 0} {
      lappend paths $path
    }
    set path [dict create start $start end $end slack $slack depth 0 rows 0]
    set section path
  } elseif {$section eq "path"} {
    if {$line eq ""} {
      lappend paths $path
      set path {}
      set section between
    } elseif {[regexp {^ +arrival +load +slew +pins +cell$} $line]} {
    } elseif {[regexp $row_pattern $line -> cell instance]} {
      dict incr path rows
      if {[dict get $path rows] > 1 && $instance ne "left to layout"} {
        dict incr path depth
      }
    } else {
      fail "unparsed line $line_number of $out/estimate.txt: $line"
    }
  } elseif {[string match "Operators *" $line]} {
    set section operators
  } elseif {$section eq "head" &&
            ([string match "Module *" $line] || [string match "Figures *" $line] ||
             [string match "Times count *" $line] ||
             [string match "Cells have no names here*" $line] || $line eq "")} {
  } elseif {$section eq "between" && $line eq ""} {
  } elseif {$section eq "operators"} {
  } else {
    fail "unparsed line $line_number of $out/estimate.txt: $line"
  }
}
if {[dict size $path] > 0} {
  lappend paths $path
}
if {[llength $paths] == 0} {
  fail "no timed path in $out/estimate.txt"
}
proc by_slack {a b} {
  set difference [expr {[dict get $a slack] - [dict get $b slack]}]
  expr {$difference < 0 ? -1 : ($difference > 0 ? 1 : 0)}
}
set paths [lsort -command by_slack $paths]
set worst [dict get [lindex $paths 0] slack]

set report [open $out/report.txt w]
puts $report "block $options(-name) (top $top)"
puts $report "slow corner, clk period [get_property [get_clocks clk] period] ps"
puts $report "cells [dict get $results cells]"
puts $report "registers [dict get $results registers]"
set kinds {}
foreach kind [lsort [dict keys $macro_kinds]] {
  lappend kinds "[dict get $macro_kinds $kind] x $kind"
}
puts $report "macros $macro_count[expr {$macro_count > 0 ? " ([join $kinds {, }])" : ""}]"
puts $report [format "area %.1f um2 (macros %.1f um2)" [dict get $results area] $macro_area]
puts $report [format "worst setup slack %.0f ps" $worst]
puts $report "worst paths (slack ps, logic depth, start, end)"
foreach entry [lrange $paths 0 2] {
  puts $report [format "  %6.0f  %3d  %s  ->  %s" [dict get $entry slack] [dict get $entry depth] \
    [dict get $entry start] [dict get $entry end]]
}
close $report
