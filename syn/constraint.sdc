# Clocks and port delays

set clk_period 3125
set lnk_clk_period 2941

# Port budgets, as shares of the period. A port of gbf_top meets the SoC,
# which gives each input 80% of the period and takes each output 20%
# before the edge. A net between two units is due at the unit that takes
# it at unit_arrival_pct of the period, which is also where the unit that
# drives it must have it, so the logic at its two ends never adds up to
# more than one period. The nets in late_nets are due later, and the unit
# that takes them gets less of the period, because they pass through a
# unit from one of its inputs (the record handshake of gbf_reg, for one),
# leave an adder (cmp_room) or pass the OR gates of gbf_top that join the
# table error flags of four units (tbl_*). Their names may hold wildcards.
set block_max_pct 0.2
set unit_arrival_pct 0.25
set late_nets [dict create rxd_row_ready 0.55 env_vox_valid 0.55 hlth_rd_value 0.55 *_rec_ready 0.5 hlth_wr 0.5 cmp_room 0.45 tbl_sbe 0.3 tbl_dbe 0.3 tbl_err_addr 0.3]

# Every output holds its value for hold_pct of the period after the edge,
# and every input is taken to change no earlier, so the hold repair of the
# unit that takes a net assumes no more margin than its driver keeps.
set hold_pct 0.02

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

# Bound the clock crossings
# Every path between the clocks gets a maximum delay of one lnk_clk period,
# the shorter one, and no hold check, as their edges have no fixed relation.
# The bits of each Gray code then reach their first synchronizer flop within
# one destination period of each other, and a FIFO word settles before the
# read side can see its pointer leave the second flop. A clock group would
# instead leave these paths untimed.
if {[llength $clocks] == 2} {
  set crossing_max_delay [expr {min($clk_period, $lnk_clk_period)}]
  foreach {from to} {clk lnk_clk lnk_clk clk} {
    set_max_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] $crossing_max_delay
    set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
  }
}

# The port delays below refer to the ideal clock edge. After the clock tree,
# syn/cts_repair.tcl refers each of them to the clock pin of a register at
# the median latency of its clock, because the blocks around a unit hang on
# the same balanced tree and see about the same latency.

# Give the share of the period at which a port's net arrives
proc gbf_port_arrival {name} {
  global block_max_pct unit_arrival_pct late_nets
  regsub {\[.*$} $name {} base
  if {[regexp {^(rst_n|lnk_rst_n|lnk_valid|lnk_ctrl|lnk_data|txr_valid|txr_ready|txr_event_id|txr_origin|tx_trigger|s_axil_.*|m_axi_.*|m_axis_.*|irq)$} $base]} {
    return block
  }
  dict for {pattern arrival} $late_nets {
    if {[string match $pattern $base]} {
      return $arrival
    }
  }
  return $unit_arrival_pct
}

# Set input delays, the link inputs on lnk_clk and the others on clk
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  set arrival [gbf_port_arrival $name]
  if {$arrival eq "block"} {
    set arrival $block_max_pct
  }
  set clock clk
  set period $clk_period
  if {[regexp {^lnk_(rst_n|valid|ctrl|data)(\[|$)} $name]} {
    set clock lnk_clk
    set period $lnk_clk_period
  }
  if {[llength [get_clocks -quiet $clock]] > 0} {
    set_input_delay -clock $clock -max [expr {$period * $arrival}] $port
    set_input_delay -clock $clock -min [expr {$period * $hold_pct}] $port
  }
}

# Set output delays, every output is in the core domain
if {[llength [get_clocks -quiet clk]] > 0} {
  foreach port [all_outputs] {
    set arrival [gbf_port_arrival [get_full_name $port]]
    set required [expr {$arrival eq "block" ? $block_max_pct : 1.0 - $arrival}]
    set_output_delay -clock clk -max [expr {$clk_period * $required}] $port
    set_output_delay -clock clk -min [expr {-$clk_period * $hold_pct}] $port
  }
}
