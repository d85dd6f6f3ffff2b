# gatesyn script: tools/synth.tcl with the inner stages written for eqcheck

set stages_index [lsearch -exact $argv -stages]
if {$stages_index < 0 || $stages_index + 1 >= [llength $argv]} {
  puts stderr "equiv_synth.tcl: missing -stages"
  exit 2
}
set stages_dir [lindex $argv [expr {$stages_index + 1}]]
set argv [lreplace $argv $stages_index [expr {$stages_index + 1}]]

# The stages do not change the netlist, so this block's netlist is the one make synth writes
rename synthesize synthesize_plain
proc synthesize {args} {
  global stages_dir
  synthesize_plain -stages $stages_dir {*}$args
}

source [file join [file dirname [info script]] synth.tcl]
