# Unit figures after the final report, read by scripts/pnr_report.py

set block [ord::get_db_block]

# Logic cells, without fill and tap cells
set physical [find_physical_only_masters]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] < 0} {
    incr cells
    set width [ord::dbu_to_microns [$master getWidth]]
    set height [ord::dbu_to_microns [$master getHeight]]
    set area [expr {$area + $width * $height}]
  }
}

# Signal and clock nets with two or more pins and no wire
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}

set channel [open $::env(REPORTS_DIR)/6_signoff.rpt w]
puts $channel "design $::env(DESIGN_NAME)"
foreach corner $::env(CORNERS) {
  puts $channel [format "setup %s worst slack %.1f" $corner [worst_slack -max -corner $corner]]
  puts $channel [format "hold %s worst slack %.1f" $corner [worst_slack -min -corner $corner]]
}

# Clocks with a source, as a virtual clock of port delays has no domain
set clocks {}
foreach clock [all_clocks] {
  if {![get_property $clock is_virtual]} {
    lappend clocks $clock
  }
}
puts $channel "clocks [llength $clocks]"
set clock_ports {}
foreach clock $clocks {
  set sources [lmap source [get_property $clock sources] {get_full_name $source}]
  lappend clock_ports {*}$sources
  puts $channel [format "clock %s period %.1f ports %s" [get_name $clock] [get_property $clock period] \
    [join $sources ,]]
}

# Registers that no clock with a source reaches are not timed at all
set clocked [dict create]
foreach clock $clocks {
  foreach register [all_registers -cells -clock [get_name $clock]] {
    dict set clocked [get_full_name $register] 1
  }
}
set registers [all_registers -cells]
set unclocked 0
foreach register $registers {
  if {![dict exists $clocked [get_full_name $register]]} {
    incr unclocked
  }
}
puts $channel "registers [llength $registers] unclocked $unclocked"

# Port delays as the layout holds them. The constraints are written out and
# read back in a bare interpreter, where only the port delay commands record
# anything. Each data port needs a minimum and a maximum delay for both edges.
set constraints $::env(REPORTS_DIR)/6_signoff.sdc
write_sdc -no_timestamp $constraints
set reader [interp create -safe]
$reader eval {
  proc unknown {args} {
    return {}
  }
  proc get_ports {args} {
    return [list ports [lsearch -all -inline -not -glob $args -*]]
  }
  proc record_delay {direction arguments} {
    global delays
    set edges {}
    set limits {}
    set ports {}
    foreach argument $arguments {
      switch -- $argument {
        -rise { lappend edges rise }
        -fall { lappend edges fall }
        -min { lappend limits min }
        -max { lappend limits max }
        default {
          if {[lindex $argument 0] eq "ports"} {
            lappend ports {*}[lindex $argument 1]
          }
        }
      }
    }
    if {[llength $edges] == 0} {
      set edges {rise fall}
    }
    if {[llength $limits] == 0} {
      set limits {min max}
    }
    foreach port $ports {
      foreach edge $edges {
        foreach limit $limits {
          set delays($direction,$port,$edge,$limit) 1
        }
      }
    }
  }
  proc set_input_delay {args} {
    record_delay input $args
  }
  proc set_output_delay {args} {
    record_delay output $args
  }
}
set file [open $constraints r]
$reader eval [read $file]
close $file
set port_counts [dict create input 0 output 0]
set without [dict create min {} max {}]
foreach {direction ports} [list input [all_inputs] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    if {$direction eq "input" && [lsearch -exact $clock_ports $name] >= 0} {
      continue
    }
    dict incr port_counts $direction
    foreach limit {min max} {
      foreach edge {rise fall} {
        if {![$reader eval [list info exists delays($direction,$name,$edge,$limit)]]} {
          dict lappend without $limit $name
          break
        }
      }
    }
  }
}
interp delete $reader
puts $channel [format "port_delays inputs %d outputs %d without_min %d without_max %d" \
  [dict get $port_counts input] [dict get $port_counts output] \
  [llength [dict get $without min]] [llength [dict get $without max]]]
foreach limit {min max} {
  foreach name [dict get $without $limit] {
    puts $channel "port_without_delay $limit $name"
  }
}

puts $channel "cells $cells"
puts $channel [format "area %.1f" $area]
puts $channel "routed_nets $routed"
puts $channel "unrouted_nets $unrouted"

# A net with wire can still be open. The check of the wiring that the flow
# names in PNR_WIRING_CHECK counts opens, dead ends, rings and joints; with
# none named the line is missing and the summary fails.
if {[info exists ::env(PNR_WIRING_CHECK)] && $::env(PNR_WIRING_CHECK) ne ""} {
  source $::env(PNR_WIRING_CHECK)
  puts $channel "wiring_faults [wiring_faults]"
}

# Clock-domain crossings of a unit with two clocks. For every path between
# the clocks, and for each kind of crossing in PNR_CROSSINGS that the
# constraints bound, we give the endpoints, those that no delay limit times,
# and the worst slack per corner, and print the worst path of each in full.
# A kind whose pins are not found has no endpoints, which fails the summary.
if {[llength $clocks] == 2} {
  lassign $clocks first second
  set crossing_report $::env(REPORTS_DIR)/6_crossings.rpt
  file delete $crossing_report
  set crossing_pins [dict create \
    gray [get_pins -quiet *_ptr_sync.meta_q*/D] \
    storage [get_pins -quiet *mem*/Q*] \
    handshake [get_pins -quiet *_sync.dst_data*/D]]
  set kinds [concat all $::env(PNR_CROSSINGS)]
  puts $channel "crossing_kinds $kinds"
  foreach corner $::env(CORNERS) {
    foreach kind $kinds {
      set ends {}
      foreach {source destination} [list $first $second $second $first] {
        set points [list -from $source -to $destination]
        if {$kind ne "all"} {
          lappend points -through [dict get $crossing_pins $kind]
        }
        # An empty list of pins would select every path
        if {[lsearch -exact $points {}] >= 0} {
          continue
        }
        lappend ends {*}[find_timing_paths {*}$points -path_delay max -corner $corner -unconstrained \
          -group_path_count 1000000 -endpoint_path_count 1]
      }
      set unbounded 0
      set worst ""
      foreach end $ends {
        if {![$end is_path_delay]} {
          incr unbounded
        } elseif {$worst eq "" || [get_property $end slack] < [get_property $worst slack]} {
          set worst $end
        }
      }
      set slack [expr {$worst eq "" ? "none" : [format %.1f [get_property $worst slack]]}]
      puts $channel "crossing $kind $corner worst slack $slack endpoints [llength $ends] unbounded $unbounded"
      if {$worst ne ""} {
        set report [open $crossing_report a]
        puts $report "# $kind crossings, $corner corner, worst path"
        close $report
        report_checks -from [get_property $worst startpoint] -to [get_property $worst endpoint] \
          -path_delay max -corner $corner -format full >> $crossing_report
      }
    }
  }
}
close $channel
