# Clocks and port delays

set clk_period 3125
set lnk_clk_period 2941
set io_max_pct 0.2
set input_min_pct 0.05
set output_min_pct -0.02

# Create the clocks this design has
set clocks {}
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clk_period [get_ports clk]
  lappend clocks clk
}
if {[llength [get_ports -quiet lnk_clk]] > 0} {
  create_clock -name lnk_clk -period $lnk_clk_period [get_ports lnk_clk]
  lappend clocks lnk_clk
}

# The two domains meet only in the port FIFOs, whose pointers cross through
# the synchronizer wrapper.
if {[llength $clocks] == 2} {
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks lnk_clk]
}

# The port delays below refer to the ideal clock edge. After the clock tree,
# syn/cts_repair.tcl refers each of them to the clock pin of a register at
# the median latency of its clock, because the blocks around a unit hang on
# the same balanced tree and see about the same latency.

# Sort the ports by domain
set lnk_inputs {}
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[regexp {^lnk_(rst_n|valid|ctrl|data)(\[|$)} [get_full_name $port]]} {
    lappend lnk_inputs $port
  } else {
    lappend core_inputs $port
  }
}

# Set input delays
if {[llength [get_clocks -quiet clk]] > 0 && [llength $core_inputs] > 0} {
  set_input_delay -clock clk -max [expr {$clk_period * $io_max_pct}] $core_inputs
  set_input_delay -clock clk -min [expr {$clk_period * $input_min_pct}] $core_inputs
}
if {[llength [get_clocks -quiet lnk_clk]] > 0 && [llength $lnk_inputs] > 0} {
  set_input_delay -clock lnk_clk -max [expr {$lnk_clk_period * $io_max_pct}] $lnk_inputs
  set_input_delay -clock lnk_clk -min [expr {$lnk_clk_period * $input_min_pct}] $lnk_inputs
}

# Set output delays, every output is in the core domain. The negative
# minimum asks for 62 ps of hold margin at the receiving flop, to cover its
# hold time and the clock skew between blocks.
if {[llength [get_clocks -quiet clk]] > 0} {
  set_output_delay -clock clk -max [expr {$clk_period * $io_max_pct}] [all_outputs]
  set_output_delay -clock clk -min [expr {$clk_period * $output_min_pct}] [all_outputs]
}
