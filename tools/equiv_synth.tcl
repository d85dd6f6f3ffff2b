# gatesyn script: tools/synth.tcl with the inner stages written for eqcheck

proc take_option {name} {
  global argv
  set values {}
  while {[set index [lsearch -exact $argv $name]] >= 0} {
    if {$index + 1 >= [llength $argv]} {
      puts stderr "equiv_synth.tcl: no value after $name"
      exit 2
    }
    lappend values [lindex $argv [expr {$index + 1}]]
    set argv [lreplace $argv $index [expr {$index + 1}]]
  }
  return $values
}

# Options of this wrapper, taken off before synth.tcl reads the rest
set stages_dir [take_option -stages]
if {[llength $stages_dir] != 1} {
  puts stderr "equiv_synth.tcl: give -stages once"
  exit 2
}
set stages_dir [lindex $stages_dir 0]
set box_modules [take_option -blackbox]

# The stages do not change the netlist, so without boxes this block's netlist is the one make
# synth writes
rename synthesize synthesize_plain
proc synthesize {args} {
  global stages_dir
  synthesize_plain -stages $stages_dir {*}$args
}

# Modules under -blackbox stay instances, and their own netlists are proved apart
rename read_rtl read_rtl_plain
proc read_rtl {args} {
  global box_modules
  set box_args {}
  foreach module $box_modules {
    lappend box_args -blackbox $module
  }
  read_rtl_plain {*}$box_args {*}$args
}

# A box has no Liberty area, so the summary of synth.tcl counts it as zero
rename get_property get_property_plain
proc get_property {args} {
  set value [get_property_plain {*}$args]
  if {$value eq "" && [lindex $args end] eq "area"} {
    return 0
  }
  return $value
}

source [file join [file dirname [info script]] synth.tcl]
