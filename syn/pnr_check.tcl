# Layout checks of one unit

set top $::env(GBF_TOP)
set results $::env(GBF_RESULTS)
set reports $::env(GBF_REPORTS)
set logs $::env(GBF_LOGS)
set failures {}

# Clock periods in ps
set periods [dict create clk 3125 lnk_clk 2941]

# Drift of the reference pin from the sink median allowed after routing, in ps
set reference_drift 5.0

proc fail {message} {
  global failures
  puts "FAIL $message"
  lappend failures $message
}

# Read a whole file, or fail when it is missing
proc slurp {path} {
  if {![file readable $path]} {
    fail "missing report $path"
    return ""
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# Check every file of the flow and the Liberty lists
foreach path [list $logs/5_2_route.log $reports/5_route_drc.rpt $logs/6_report.log \
    $results/6_final.odb $results/6_final.spef $results/6_final.sdc] {
  if {![file readable $path]} {
    fail "missing report $path"
  }
}
foreach corner {WC BC} {
  if {[llength $::env(GBF_${corner}_LIBS)] == 0} {
    fail "no Liberty files for $corner"
  }
}

# Check the corner of every Liberty file. A cell library must be a slow
# (SS) file at WC and a fast (FF) file at BC, and a macro library of
# rtl/common/macros is the same file at both corners.
set macro_names [lmap model [glob -nocomplain [file join [file dirname [info script]] .. rtl common macros *.v]] {
  file rootname [file tail $model]
}]
set cell_families [dict create WC {} BC {}]
set macro_libs [dict create WC {} BC {}]
foreach {corner process} {WC SS BC FF} {
  foreach lib $::env(GBF_${corner}_LIBS) {
    set name [file tail $lib]
    if {[regexp {_(SS|FF|TT|SF|FS)_} $name -> found]} {
      if {$found ne $process} {
        fail "$corner Liberty file $name is from the $found corner, not $process"
      }
      dict lappend cell_families $corner [regsub {_(SS|FF|TT|SF|FS)_} $name {_}]
    } elseif {[regexp {^(.*)\.lib$} $name -> macro] && $macro in $macro_names} {
      dict lappend macro_libs $corner $lib
    } else {
      fail "$corner Liberty file $name is neither a cell library of a corner nor a macro library"
    }
  }
  if {[llength [dict get $cell_families $corner]] == 0} {
    fail "no cell library in the $corner Liberty files"
  }
}
if {[lsort [dict get $cell_families WC]] ne [lsort [dict get $cell_families BC]]} {
  fail "the WC and BC Liberty files are not the same cell libraries"
}
foreach {corner other} {WC BC BC WC} {
  foreach lib [dict get $macro_libs $corner] {
    if {$lib ni [dict get $macro_libs $other]} {
      fail "macro library [file tail $lib] is in the $corner Liberty files only"
    }
  }
}
puts [format "== liberty wc %d SS cell libraries bc %d FF cell libraries macros %d" \
  [llength [dict get $cell_families WC]] [llength [dict get $cell_families BC]] [llength [dict get $macro_libs WC]]]
if {[llength $failures] > 0} {
  exit 1
}

# Take the violation count of each router iteration
set iterations 0
set counts {}
set complete 0
set route_lines [split [slurp $logs/5_2_route.log] "\n"]
foreach line $route_lines {
  if {[regexp {DRT-0195} $line]} {
    incr iterations
    set complete 0
  } elseif {[regexp {DRT-0199|Number of violations} $line]} {
    if {[regexp {^\[INFO DRT-0199\]\s+Number of violations = ([0-9]+)\.?\s*$} $line -> count]} {
      lappend counts $count
    } else {
      fail "cannot parse router line: $line"
      lappend counts -
    }
    set complete 0
  } elseif {[regexp {DRT-0198} $line]} {
    set complete 1
  } elseif {[regexp {^\[ERROR} $line]} {
    fail "router log has an error: $line"
  }
}

# Require a count after every iteration and a finished router
set drc -
if {$iterations == 0} {
  fail "no router iteration in 5_2_route.log"
} elseif {[llength $counts] != $iterations} {
  fail "5_2_route.log has $iterations router iterations but [llength $counts] violation counts"
} else {
  set drc [lindex $counts end]
  if {$drc ne "-" && $drc != 0} {
    fail "last router iteration left $drc DRC violations"
  }
}
if {!$complete} {
  fail "5_2_route.log does not end the detailed route (no DRT-0198 after the last count)"
}

# Give the router counts, peak memory and run time. GNU time gives the
# memory in KiB although it writes KB.
puts "== router iterations $iterations violations $counts final $drc"
set router_memory ""
foreach line $route_lines {
  if {![regexp {^Elapsed time:} $line]} {
    continue
  }
  if {![regexp {^Elapsed time: (?:([0-9]+):)?([0-9]+):([0-9.]+)\[h:\]min:sec\. .* Peak memory: ([0-9]+)KB\.\s*$} \
      $line -> hours minutes seconds router_memory]} {
    fail "cannot parse router time line: $line"
    set router_memory ""
    continue
  }
  if {$hours eq ""} {
    set hours 0
  }
  set router_minutes [expr {round(($hours * 3600 + $minutes * 60 + $seconds) / 60.0)}]
}
if {$router_memory eq ""} {
  fail "no router time and peak memory in 5_2_route.log"
} else {
  puts [format "== router memory %.2f GiB (%d KiB) minutes %d" [expr {$router_memory / 1048576.0}] \
    $router_memory $router_minutes]
}

# Give the hold repair after the clock tree and after global route. A
# repair that finds no violation prints RSZ-0033 instead of RSZ-0046 and
# RSZ-0032, and counts as no endpoint and no buffer. A repair that stops
# short of its margin prints RSZ-0064 before or after its RSZ-0032, or in
# place of it, and then its buffers are given as unreported.
proc close_short_repair {} {
  upvar open open pending pending unreported unreported finished finished
  if {$open && $pending} {
    incr unreported
    incr finished
    set open 0
  }
  set pending 0
}
foreach {step log} {cts 4_1_cts.log grt 5_1_grt.log} {
  set repairs 0
  set finished 0
  set open 0
  set endpoints 0
  set buffers 0
  set unreported 0
  set short 0
  set pending 0
  set last ""
  foreach line [split [slurp $logs/$log] "\n"] {
    if {[regexp {^repair_timing( |$)} $line]} {
      close_short_repair
      incr repairs
    } elseif {[regexp {RSZ-00(46|32|33|64)} $line -> id]} {
      if {$id eq "46" && !$open && [regexp {^\[INFO RSZ-0046\] Found ([0-9]+) endpoints with hold violations\.\s*$} $line -> count]} {
        incr endpoints $count
        set open 1
      } elseif {$id eq "32" && $open && [regexp {^\[INFO RSZ-0032\] Inserted ([0-9]+) hold buffers\.\s*$} $line -> count]} {
        incr buffers $count
        set open 0
        incr finished
        if {$pending} {
          incr short
          set pending 0
        }
      } elseif {$id eq "33" && !$open && [regexp {^\[INFO RSZ-0033\] No hold violations found\.\s*$} $line]} {
        incr finished
      } elseif {$id eq "64" && ($open || $last eq "32")
          && [regexp {^\[WARNING RSZ-0064\] Unable to repair all hold checks within margin\.\s*$} $line]} {
        if {$open} {
          set pending 1
        } else {
          incr short
        }
      } else {
        fail "cannot parse hold repair line in $log: $line"
      }
      set last $id
    }
  }
  close_short_repair
  if {$repairs == 0} {
    fail "no repair_timing in $log"
  } elseif {$open || $finished != $repairs} {
    fail "$log has $repairs repairs but $finished hold results"
  } else {
    if {$short > 0} {
      puts "$log: $short hold repairs stopped short of the margin after giving their buffers"
    }
    if {$unreported > 0} {
      puts "== hold $step endpoints $endpoints buffers $buffers and those of $unreported repairs that stopped short of the margin (unreported)"
    } else {
      puts "== hold $step endpoints $endpoints buffers $buffers"
    }
  }
}

# Give the flow run time that syn/pnr.sh wrote beside the results
set flow_minutes [string trim [slurp $results.minutes]]
if {$flow_minutes eq ""} {
  fail "no flow minutes in [file tail $results].minutes"
} elseif {![string is integer -strict $flow_minutes]} {
  fail "cannot parse flow minutes in [file tail $results].minutes: $flow_minutes"
} else {
  puts "== flow minutes $flow_minutes"
}

# List the violations of the router report
set listed 0
foreach line [split [slurp $reports/5_route_drc.rpt] "\n"] {
  if {[string trim $line] eq ""} {
    continue
  }
  if {[regexp {^violation type:\s*(.*)$} $line -> type]} {
    if {$listed < 20} {
      puts "drc $type"
    }
    incr listed
  } elseif {![regexp {^\s+(srcs:|bbox = )} $line]} {
    fail "cannot parse DRC report line: $line"
  }
}
if {$listed != 0} {
  fail "5_route_drc.rpt lists $listed DRC violations"
}

# Take the area and utilization of the final report
set area ""
foreach line [split [slurp $logs/6_report.log] "\n"] {
  if {[regexp {^Design area} $line]} {
    if {![regexp {^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.?\s*$} $line -> area utilization]} {
      fail "cannot parse area line: $line"
    }
  }
}
if {$area eq ""} {
  fail "no design area in 6_report.log"
  set area -
  set utilization -
}

# Read the routed design at both corners
suppress_msg 1212 1111 1140
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(GBF_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
foreach corner {WC BC} {
  read_spef -corner $corner $results/6_final.spef
}
set block [ord::get_db_block]
if {[$block getName] ne $top} {
  fail "6_final.odb holds [$block getName], not $top"
}

# Give the build, the commit and the die
foreach name {GBF_VARIANT GBF_COMMIT} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    fail "$name is not set"
    set ::env($name) -
  }
}
puts "== build $top size $::env(GBF_VARIANT) commit $::env(GBF_COMMIT)"
set die [$block getDieArea]
set microns [$block getDbUnitsPerMicron]
if {[$die dx] <= 0 || [$die dy] <= 0} {
  fail "6_final.odb has no die area"
} else {
  puts [format "== die %.3f x %.3f um" [expr {double([$die dx]) / $microns}] [expr {double([$die dy]) / $microns}]]
}

# Count cells, macros and nets without wires
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isFiller] || $type eq "CORE_WELLTAP" || [string match ENDCAP* $type]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    if {$unrouted < 10} {
      puts "unrouted [$net getName]"
    }
    incr unrouted
  }
}
if {$unrouted != 0} {
  fail "$unrouted nets are not routed"
}

# Require exactly the two clocks, each on its own port
foreach clock [all_clocks] {
  set name [get_name $clock]
  if {![dict exists $periods $name]} {
    fail "unexpected clock $name"
    continue
  }
  set period [get_property $clock period]
  if {abs($period - [dict get $periods $name]) > 0.001} {
    fail "clock $name has a period of $period ps, not [dict get $periods $name] ps"
  }
  set sources [get_property $clock sources]
  if {[llength $sources] != 1 || [get_full_name $sources] ne $name} {
    fail "clock $name is not on port $name"
  }
}
dict for {name period} $periods {
  if {[llength [get_ports -quiet $name]] > 0 && [llength [get_clocks -quiet $name]] == 0} {
    fail "port $name has no clock"
  }
}

# Parse the constraints as written back. Every port needs a minimum and a
# maximum delay on both edges against a clock. The only exceptions allowed
# are the crossing bounds between clk and lnk_clk, a maximum delay without
# clock latency and a false hold path in each direction.
source [file join [file dirname [info script]] clock_sinks.tcl]
set sdc_lines [gbf_sdc_lines gbf_pnr]
set delays [dict create]
set delay_values [dict create]
set port_clocks [dict create]
set unclocked 0
set ideal 0
set references [dict create]
set crossing_bounds [dict create]
set crossing_holds [dict create]
set clock_pair {-from \[get_clocks \{(clk|lnk_clk)\}\] -to \[get_clocks \{(clk|lnk_clk)\}\]}
foreach line $sdc_lines {
  if {$line eq "" || [string match #* $line]} {
    continue
  }
  if {[regexp {^current_design (\S+)$} $line -> design]} {
    if {$design ne $top} {
      fail "6_final.sdc is for $design, not $top"
    }
  } elseif {[regexp {^create_clock -name \S+ -period [0-9.]+ (\[get_ports \{\S+\}\])?$} $line]} {
    continue
  } elseif {[regexp {^set_propagated_clock \[get_clocks \{\S+\}\]$} $line]} {
    continue
  } elseif {[regexp "^set_max_delay -ignore_clock_latency $clock_pair (\\S+)\$" $line -> from to value]
      && $from ne $to} {
    dict lappend crossing_bounds "$from $to" $value
  } elseif {[regexp "^set_false_path -hold $clock_pair\$" $line -> from to] && $from ne $to} {
    dict incr crossing_holds "$from $to"
  } elseif {[regexp {^set_clock_groups } $line]} {
    fail "clock group in the SDC, which leaves the crossings untimed: $line"
  } elseif {[regexp {^set_(input|output)_delay (-?[0-9.]+)( -clock \[get_clocks \{(\S+)\}\])?((?: -(?:rise|fall|min|max|add_delay))*)( -reference_pin \[get_pins \{(\S+)\}\])? \[get_ports \{([^\}]+)\}\]$} $line -> kind value clock clock_name options reference reference_pin ports]} {
    if {$clock eq ""} {
      incr unclocked
      continue
    }
    if {$reference eq ""} {
      incr ideal
    } else {
      dict set references $clock_name $reference_pin 1
    }
    set bounds [expr {[regexp -- {-(min|max)} $options -> bound] ? $bound : "min max"}]
    set edges [expr {[regexp -- {-(rise|fall)} $options -> edge] ? $edge : "rise fall"}]
    foreach port $ports {
      dict set port_clocks $port $clock_name 1
      foreach bound $bounds {
        foreach edge $edges {
          dict set delays "$port $bound $edge" 1
          dict lappend delay_values "$port $bound $edge" [list $kind $clock_name $value]
        }
      }
    }
  } else {
    fail "cannot parse SDC line: $line"
  }
}
if {$unclocked != 0} {
  fail "$unclocked port delays have no clock"
}

# Require one crossing bound of one lnk_clk period, the shorter one, and one
# false hold path in each direction when the design has both clocks, and
# none when it has one
set crossing_rule [tcl::mathfunc::min {*}[dict values $periods]]
set both_clocks [expr {[llength [get_clocks -quiet {clk lnk_clk}]] == 2}]
foreach {from to} {clk lnk_clk lnk_clk clk} {
  set bounds [expr {[dict exists $crossing_bounds "$from $to"] ? [dict get $crossing_bounds "$from $to"] : {}}]
  set holds [expr {[dict exists $crossing_holds "$from $to"] ? [dict get $crossing_holds "$from $to"] : 0}]
  if {!$both_clocks} {
    if {[llength $bounds] + $holds > 0} {
      fail "crossing exception from $from to $to in a design with one clock"
    }
    continue
  }
  if {[llength $bounds] != 1} {
    fail "[llength $bounds] crossing bounds from $from to $to, not 1"
  } elseif {![string is double -strict [lindex $bounds 0]]} {
    fail "cannot parse the crossing bound from $from to $to: [lindex $bounds 0]"
  } elseif {abs([lindex $bounds 0] - $crossing_rule) > 0.005} {
    set looser [expr {[lindex $bounds 0] > $crossing_rule ? "looser" : "tighter"}]
    fail "crossing bound from $from to $to is [lindex $bounds 0] ps, $looser than the rule of $crossing_rule ps"
  }
  if {$holds != 1} {
    fail "$holds false hold paths from $from to $to, not 1"
  }
}
if {$ideal != 0} {
  fail "$ideal port delays refer to the ideal clock edge, not to a clock pin of the tree"
}
set missing 0
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  foreach bound {min max} {
    foreach edge {rise fall} {
      if {![dict exists $delays "[get_full_name $port] $bound $edge"]} {
        if {$missing < 20} {
          puts "no $bound delay on port [get_full_name $port] ($edge)"
        }
        incr missing
      }
    }
  }
}
if {$missing != 0} {
  fail "$missing port delays are missing"
}

# Compare every port delay with the budget of constraint.sdc. The share
# settings and gbf_port_arrival are taken from that file, so the check and
# the constraints share one rule, and the shares must leave the logic at
# the two ends of a net no more than one period.
set sdc_text [read [set channel [open [file join [file dirname [info script]] constraint.sdc] r]]]
close $channel
foreach name {block_max_pct unit_arrival_pct late_nets hold_pct} {
  if {![regexp -line "^set $name \\S.*\$" $sdc_text line]} {
    fail "constraint.sdc does not set $name"
    continue
  }
  eval $line
}
if {[regexp -lineanchor {^proc gbf_port_arrival .*?\n\}} $sdc_text procedure]} {
  eval $procedure
} else {
  fail "constraint.sdc has no gbf_port_arrival"
  proc gbf_port_arrival {name} { return -1 }
}
foreach {name share} [concat unit_arrival_pct $unit_arrival_pct block_max_pct $block_max_pct hold_pct $hold_pct $late_nets] {
  if {!($share > 0.0 && $share < 1.0)} {
    fail "share $name of constraint.sdc is $share, not between 0 and 1"
  }
}
set wrong 0
set checked [dict create]
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [get_full_name $port]
  set kind [expr {[get_property $port direction] eq "input" ? "input" : "output"}]
  set clock clk
  if {$kind eq "input" && [regexp {^lnk_(rst_n|valid|ctrl|data)(\[|$)} $name]} {
    set clock lnk_clk
  }
  set arrival [gbf_port_arrival $name]
  if {$arrival eq "block"} {
    set max_share $block_max_pct
  } elseif {$kind eq "input"} {
    set max_share $arrival
  } else {
    set max_share [expr {1.0 - $arrival}]
  }
  set min_share [expr {$kind eq "input" ? $hold_pct : -$hold_pct}]
  foreach bound {min max} {
    set expected [expr {[dict get $periods $clock] * ($bound eq "max" ? $max_share : $min_share)}]
    foreach edge {rise fall} {
      if {![dict exists $delay_values "$name $bound $edge"]} {
        continue
      }
      foreach delay [dict get $delay_values "$name $bound $edge"] {
        lassign $delay delay_kind delay_clock value
        if {$delay_kind ne $kind || $delay_clock ne $clock || abs($value - $expected) > 0.005} {
          if {$wrong < 20} {
            puts [format "delay of port %s (%s %s) is %s %s ps against %s, not %.4f ps against %s" \
              $name $bound $edge $delay_kind $value $delay_clock $expected $clock]
          }
          incr wrong
        } else {
          dict set checked "$clock $kind $bound" [format %.2f $value] 1
          dict set checked "$clock $kind" $name 1
        }
      }
    }
  }
}
if {$wrong != 0} {
  fail "$wrong port delays differ from the rule of constraint.sdc"
}
foreach clock {clk lnk_clk} {
  set figures {}
  foreach kind {input output} {
    if {![dict exists $checked "$clock $kind"]} {
      continue
    }
    lappend figures "${kind}s [dict size [dict get $checked "$clock $kind"]]"
    foreach bound {max min} {
      if {[dict exists $checked "$clock $kind $bound"]} {
        lappend figures "$bound [join [lsort -real [dict keys [dict get $checked "$clock $kind $bound"]]] /]"
      }
    }
  }
  if {[llength $figures] > 0} {
    puts "== delays $clock [join $figures]"
  }
}

# Measure the clock latency of the register and macro sinks
set middle [dict create]
set sorted_sinks [dict create]
foreach clock [all_clocks] {
  set name [get_name $clock]
  lassign [gbf_clock_sinks $name] register_pins macro_pins
  if {[llength $register_pins] == 0} {
    fail "clock $name reaches no register"
    continue
  }
  set latencies [dict create]
  foreach corner {WC BC} {
    set all {}
    foreach {kind pins} [list registers $register_pins macros $macro_pins] {
      set values {}
      foreach pin $pins {
        set value [gbf_pin_latency $pin $corner]
        if {![string is double -strict $value] || abs($value) > 1e6} {
          fail "no clock arrival of $name at [get_full_name $pin] at $corner"
          continue
        }
        dict set latencies [get_full_name $pin] $corner $value
        lappend values $value
      }
      lappend all {*}$values
      if {[llength $pins] == 0} {
        puts "== latency $name $corner $kind 0"
        continue
      }
      if {[llength $values] == 0} {
        fail "no latency of the $kind of $name at $corner"
        continue
      }
      puts [format "== latency %s %s %s %d min %.1f median %.1f max %.1f" $name $corner $kind \
        [llength $pins] {*}[gbf_spread $values]]
    }
    if {[llength $all] > 0} {
      dict set middle $name $corner [list {*}[gbf_quartiles $all] [lindex [gbf_spread $all] 1]]
      dict set sorted_sinks $name $corner [lsort -real $all]
    }
  }

  # Require one reference pin, a register of this clock, whose latency lies
  # in the middle half of the sinks at each corner. The repair step picks the
  # pin on the tree before its repair and routing, so a pin within 5 ps of
  # the median passes too, to allow for the drift of a narrow middle half.
  if {![dict exists $references $name]} {
    continue
  }
  set pins [dict keys [dict get $references $name]]
  if {[llength $pins] != 1} {
    fail "port delays of $name refer to [llength $pins] clock pins"
    continue
  }
  set pin [lindex $pins 0]
  if {![dict exists $latencies $pin]} {
    fail "reference pin $pin of $name is not a register or macro clock pin of $name"
    continue
  }
  if {[lsearch -exact [lmap sink $register_pins {get_full_name $sink}] $pin] < 0} {
    fail "reference pin $pin of $name is not a register clock pin"
  }
  set figures {}
  foreach corner {WC BC} {
    set latency [dict get $latencies $pin $corner]
    lassign [dict get $middle $name $corner] low high median
    if {($latency < $low || $latency > $high) && abs($latency - $median) > $reference_drift} {
      fail [format "reference latency of %s at %s is %.1f ps, outside the middle half of its sinks (%.1f to %.1f ps) and %.1f ps from their median" \
        $name $corner $latency $low $high [expr {abs($latency - $median)}]]
    }

    # Give the share of sinks with an earlier clock as the rank
    set below 0
    foreach value [dict get $sorted_sinks $name $corner] {
      if {$value >= $latency} {
        break
      }
      incr below
    }
    set rank [expr {double($below) / [llength [dict get $sorted_sinks $name $corner]]}]
    lappend figures [format "%s %.1f median %.1f q1 %.1f q3 %.1f rank %.3f" [string tolower $corner] \
      $latency $median $low $high $rank]
  }
  puts "== reference $name $pin [join $figures]"
}
foreach clock [dict keys $references] {
  if {[llength [get_clocks -quiet $clock]] == 0} {
    fail "port delays refer to the unknown clock $clock"
  }
}

# Require the delays of each port on a clock of the registers it reaches.
# Between asynchronous clocks a delay on the wrong clock leaves the port
# untimed, and no slack shows it.
set mismatched 0
foreach mismatch [gbf_port_clock_mismatches $port_clocks] {
  lassign $mismatch port clocks reached
  if {$mismatched < 20} {
    puts "port $port has delays on [join $clocks ,] but reaches registers of [join $reached ,]"
  }
  incr mismatched
}
if {$mismatched != 0} {
  fail "$mismatched ports have delays on none of the clocks of the registers they reach"
}

# Require every register clocked and every endpoint constrained
with_output_to_variable setup {
  check_setup -no_clock -unconstrained_endpoints -multiple_clock -loops -generated_clocks
}
foreach line [split $setup "\n"] {
  if {[string trim $line] ne ""} {
    fail "check_setup: [string trim $line]"
  }
}

# Require parasitics on every net that has a load. A driver without one is
# only allowed on a net with no other pin, such as an unused macro output.
with_output_to_variable annotation {
  report_parasitic_annotation -report_unannotated
}
set section ""
set found {}
foreach line [split $annotation "\n"] {
  if {[string trim $line] eq ""} {
    continue
  }
  if {[regexp {^Found ([0-9]+) (unannotated|partially unannotated) drivers\.$} $line -> count kind]} {
    set section $kind
    dict set found $kind $count
  } elseif {$section eq "unannotated" && [regexp {^\s+(\S+)$} $line -> name]} {
    set iterm [$block findITerm $name]
    set term [expr {$iterm ne "NULL" ? $iterm : [$block findBTerm $name]}]
    if {$term eq "NULL"} {
      fail "cannot find unannotated driver $name"
      continue
    }
    set net [$term getNet]
    if {$net ne "NULL" && [llength [$net getITerms]] + [llength [$net getBTerms]] > 1} {
      fail "no parasitics on net [$net getName] of driver $name"
    }
  } elseif {$section eq "partially unannotated" && [regexp {^\s+\S} $line]} {
    puts "partially unannotated:$line"
  } else {
    fail "cannot parse annotation line: $line"
  }
}
foreach kind {unannotated "partially unannotated"} {
  if {![dict exists $found $kind]} {
    fail "no count of $kind drivers from report_parasitic_annotation"
  }
}
if {[dict exists $found "partially unannotated"] && [dict get $found "partially unannotated"] != 0} {
  fail "[dict get $found {partially unannotated}] drivers reach only part of their loads in 6_final.spef"
}

# Time setup and hold at each corner
set slacks {}
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    puts "== $corner $check"
    report_checks -scenes $corner -path_delay $delay -group_path_count 1 -digits 1 -fields {fanout slew}
    set paths [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      fail "no $check path at $corner"
      lappend slacks -
      continue
    }
    set slack [expr {[[lindex $paths 0] slack] * 1e12}]
    if {$slack < 0} {
      fail "$check slack [format %.2f $slack] ps at $corner"
    }
    lappend slacks [format %.1f $slack]
  }
}

# Count the crossing endpoints and give their worst setup slack at each
# corner. Every endpoint must be timed against the crossing bound.
if {$both_clocks} {
  set crossing_counts {}
  set crossing_slacks {}
  set crossing_total 0
  foreach corner {WC BC} {
    set endpoints 0
    set unbounded 0
    set worst ""
    foreach {from to} {clk lnk_clk lnk_clk clk} {
      set paths [find_timing_paths -scenes $corner -path_delay max -from [get_clocks $from] -to [get_clocks $to] \
        -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
      foreach path $paths {
        if {![$path is_path_delay]} {
          incr unbounded
        }
      }
      if {$corner eq "WC"} {
        lappend crossing_counts "$from to $to [llength $paths]"
        incr crossing_total [llength $paths]
      }
      incr endpoints [llength $paths]
      if {[llength $paths] > 0} {
        set slack [expr {[[lindex $paths 0] slack] * 1e12}]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
          set worst_end [get_full_name [[lindex $paths 0] pin]]
        }
      }
    }
    if {$endpoints == 0} {
      fail "no crossing path is timed at $corner"
      lappend crossing_slacks -
      continue
    }
    if {$unbounded != 0} {
      fail "$unbounded of $endpoints crossing endpoints are not timed against the crossing bound at $corner"
    }
    if {$worst < 0} {
      fail [format "crossing slack %.2f ps at %s, at %s" $worst $corner $worst_end]
    }
    lappend crossing_slacks [format %.1f $worst]
  }
  puts [format "== crossings endpoints %d (%s) bound %.1f ps wc %s bc %s" $crossing_total \
    [join $crossing_counts {, }] $crossing_rule {*}$crossing_slacks]
}

puts [format "== summary %s cells %s macros %s area %s utilization %s wc %s %s bc %s %s drc %s unrouted %s" \
  $top $cells $macros $area $utilization {*}$slacks $drc $unrouted]
if {[llength $failures] > 0} {
  puts "FAIL $top: [llength $failures] checks failed"
  exit 1
}
puts "PASS $top"
