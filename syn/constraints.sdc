# Timing constraints for vdl_top and for each unit synthesized on its own (ASAP7, ps and fF)

set core_period 2604
set tck_period 40000

# The pure logic blocks of the common library have no clock port, so a virtual clock times
# them between their ports.
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $core_period [get_ports clk]
} else {
  create_clock -name clk -period $core_period
}
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Only vdl_obs and vdl_top have the JTAG port
set jtag_names {trst_n tms tdi tdo tdo_en}
set jtag_inputs [get_ports -quiet {trst_n tms tdi}]
set jtag_outputs [get_ports -quiet {tdo tdo_en}]
if {[llength [get_ports -quiet tck]] > 0} {
  create_clock -name tck -period $tck_period [get_ports tck]
  # TCK comes from a probe cable, so its setup uncertainty is 1 percent of its period
  set_clock_uncertainty -setup 400 [get_clocks tck]
  set_clock_uncertainty -hold 10 [get_clocks tck]

  # Clock crossing
  #
  # The clocks meet only in the snapshot handshake. The QPN is loaded a tck cycle before the
  # request rises and the data is held from the acknowledge to the next request, but neither
  # bus has a synchronizer, so each must reach the other side well before the two-flop
  # synchronizer passes its request or acknowledge. We therefore bound every path between the
  # clocks to one core period, measured from the launching flop without clock latency
  # (-ignore_clock_latency is the SDC form of a datapath-only delay). The hold checks of these
  # paths are cut, because the two edges have no fixed relation.
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks clk] -to [get_clocks tck]
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks tck] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
  set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]

  set_input_delay -max [expr {0.3 * $tck_period}] -clock tck $jtag_inputs
  set_input_delay -min [expr {0.02 * $tck_period}] -clock tck $jtag_inputs
  set_output_delay -max [expr {0.3 * $tck_period}] -clock tck $jtag_outputs
  set_output_delay -min 0 -clock tck $jtag_outputs
}

# Port delays of a large block
#
# The clock tree of a die several hundred microns wide reaches the registers long after the
# edge at the clock port (578 to 995 ps in vdl_mpt). Its neighbours in vdl_top sit on the same top-level tree
# and launch and sample about that late too, so in the layout of such a block (config.mk sets
# VDL_PORT_REFERENCE) the port delays count from the clock at one of its own flops rather than
# from the edge. Before the tree that clock is ideal and the delays are as for any other block.
proc port_reference_pin {} {
  set flops {}
  foreach cell [all_registers -cells -edge_triggered -clock clk] {
    if {![get_property [get_lib_cells -of_objects $cell] is_memory]} {
      lappend flops [get_full_name $cell]
    }
  }
  if {[llength $flops] == 0} {
    error "no flop for the port reference"
  }
  set flop [lindex [lsort $flops] 0]
  return [list -reference_pin [get_pins -of_objects [get_cells $flop] -filter "is_clock"]]
}

# Core ports
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact $jtag_names [get_name $port]] < 0} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $jtag_names [get_name $port]] < 0} {
    lappend core_outputs $port
  }
}

# A neighbouring unit drives and samples through a short path of its own, which leaves
# 40 percent of the cycle for logic that goes straight from an input to an output.
set port_reference {}
if {[info exists ::env(VDL_PORT_REFERENCE)] && $::env(VDL_PORT_REFERENCE)} {
  set port_reference [port_reference_pin]
}
set_input_delay -max [expr {0.3 * $core_period}] -clock clk {*}$port_reference $core_inputs
set_input_delay -min 100 -clock clk {*}$port_reference $core_inputs
set_output_delay -max [expr {0.3 * $core_period}] -clock clk {*}$port_reference $core_outputs
set_output_delay -min 0 -clock clk {*}$port_reference $core_outputs

# Port drive and load
#
# A neighbouring unit drives each input through a typical cell, an RVT BUFx2, and each output
# drives 4 fF, about 15 um of signal wire at the platform's 0.17 fF/um and a few cell inputs.
# The library is not named, so each corner takes the buffer of its own library.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
