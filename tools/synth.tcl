# Synthesis of the whole design and its timing reports, called by tools.mk

array set opt {threads 2 goal balanced overrides {} macros {} lefs {} dont_use {} params {} stages {} reference {} blackboxes {}}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value]} {
    error "argument $word is not NAME=VALUE"
  }
  set opt($name) $value
}
foreach name {top lists sdc libs out} {
  if {![info exists opt($name)]} {
    error "argument $name= is missing"
  }
}

# Expand a file list, following nested -f lists
proc read_list {path} {
  set files {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {//.*$} $line {}]]
    if {$line eq "" || [string index $line 0] eq "#"} {
      continue
    }
    if {[lindex $line 0] eq "-f"} {
      lappend files {*}[read_list [lindex $line 1]]
    } else {
      lappend files $line
    }
  }
  close $channel
  return $files
}

# Source files, with the overrides first
set override_files {}
foreach list $opt(overrides) {
  lappend override_files {*}[read_list $list]
}
set override_names [lmap path $override_files {file tail $path}]
set files $override_files
foreach list $opt(lists) {
  foreach path [read_list $list] {
    if {[file tail $path] ni $override_names} {
      lappend files $path
    }
  }
}

# Libraries, cells first since the first sets the units
read_liberty -dont_use $opt(dont_use) {*}$opt(libs)
if {[llength $opt(macros)] > 0} {
  read_liberty {*}$opt(macros)
}
if {[llength $opt(lefs)] > 0} {
  read_lef {*}$opt(lefs)
}

set_design_rules -same_polarity
set_thread_count $opt(threads)

set parameters {}
foreach assignment $opt(params) {
  lappend parameters -parameter $assignment
}
# Modules laid out on their own stay instances, timed by the Liberty model
# of their layout among the macro libraries
set boxes {}
foreach module $opt(blackboxes) {
  lappend boxes -blackbox $module
}
read_rtl -top $opt(top) {*}$parameters {*}$boxes {*}$files
read_sdc $opt(sdc)

# Reference and stage files for the equivalence check
if {$opt(reference) ne ""} {
  file mkdir [file dirname $opt(reference)]
  write_reference -findings $opt(reference).findings $opt(reference)
}
if {$opt(stages) ne ""} {
  file mkdir $opt(stages)
  synthesize -goal $opt(goal) -stages $opt(stages)
} else {
  synthesize -goal $opt(goal)
}

file mkdir $opt(out)
write_netlist $opt(out)/$opt(top).v

# Reports against the clocks of the constraints
set report $opt(out)/reports
file mkdir $report
report_results > $report/summary.txt
report_design_area > $report/area.txt
report_cell_usage -flat > $report/cells.txt
report_memories > $report/memories.txt

# Setup slack at data pins. Asynchronous set and reset pins are left out,
# since their nets are buffered only in layout.
set async [dict create]
foreach pin [all_registers -async_pins] {
  dict set async [get_full_name $pin] 1
}
proc data_pins {pins} {
  global async
  set kept {}
  foreach pin $pins {
    if {![dict exists $async [get_full_name $pin]]} {
      lappend kept $pin
    }
  }
  return $kept
}

set channel [open $report/clocks.txt w]
foreach clock [all_clocks] {
  set name [get_name $clock]
  set ends [data_pins [all_registers -clock $name -data_pins]]
  set worst 1e30
  set failing 0
  foreach pin $ends {
    set slack [get_property $pin slack_max]
    set worst [expr {min($worst, $slack)}]
    if {$slack < 0} {
      incr failing
    }
  }
  set worst [expr {[llength $ends] > 0 ? [format %.1f $worst] : "none"}]
  puts $channel [format "%-10s period %8.1f  worst setup slack %10s  failing endpoints %d of %d" \
    $name [get_property $clock period] $worst $failing [llength $ends]]
}
close $channel

# Failing endpoints by unit (two levels of hierarchy), with the worst path of each
set units [dict create]
foreach pin [concat [data_pins [all_registers -data_pins]] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {$slack >= 0} {
    continue
  }
  set path [split [get_full_name $pin] .]
  set unit [regsub -all {\[[0-9]+\]} [join [lrange $path 0 [expr {min(1, [llength $path] - 2)}]] .] {[*]}]
  if {[llength $path] < 2} {
    set unit ports
  }
  if {![dict exists $units $unit] || $slack < [lindex [dict get $units $unit] 0]} {
    set count [expr {[dict exists $units $unit] ? [lindex [dict get $units $unit] 2] : 0}]
    dict set units $unit [list $slack $pin $count]
  }
  dict set units $unit [lreplace [dict get $units $unit] 2 2 [expr {[lindex [dict get $units $unit] 2] + 1}]]
}
set order [lsort -real -index 1 [lmap {unit entry} $units {list $unit [lindex $entry 0]}]]
set channel [open $report/units.txt w]
foreach item $order {
  lassign [dict get $units [lindex $item 0]] slack pin count
  puts $channel [format "%-32s worst %9.1f  failing %7d  at %s" [lindex $item 0] $slack $count \
    [get_full_name $pin]]
}
close $channel
file delete $report/unit_paths.txt
foreach item $order {
  report_checks -to [lindex [dict get $units [lindex $item 0]] 1] -as_given >> $report/unit_paths.txt
}

report_worst_slack -max -as_given > $report/worst_slack.txt
report_tns -max -as_given > $report/tns.txt
report_checks -path_count 20 -format end -as_given > $report/endpoints.txt
report_checks -path_count 20 -as_given > $report/paths.txt

# Paths between clocks, each endpoint with its slack against the delay limit
# that the constraints give it, and the worst path in full. Endpoints at
# asynchronous set and reset pins are left out, as above. A pair of clocks
# whose paths no constraint times shows no endpoint.
set channel [open $report/crossings.txt w]
foreach source [all_clocks] {
  foreach destination [all_clocks] {
    if {[get_name $source] eq [get_name $destination]} {
      continue
    }
    report_checks -from $source -to $destination -format end -path_count 100000000 -as_given \
      > $report/crossings.tmp
    set input [open $report/crossings.tmp r]
    set kept {}
    foreach line [split [read $input] "\n"] {
      if {[regexp {^Endpoint (\S+), slack} $line -> name] && ![dict exists $async $name]} {
        lappend kept $line $name
      }
    }
    close $input
    file delete $report/crossings.tmp
    puts $channel "# from [get_name $source] to [get_name $destination], [expr {[llength $kept] / 2}] endpoints"
    foreach {line name} $kept {
      puts $channel $line
    }
    if {[llength $kept] > 0} {
      set worst [lindex $kept 1]
      set end [expr {[string first / $worst] >= 0 ? [get_pins $worst] : [get_ports $worst]}]
      close $channel
      report_checks -from $source -to $end -as_given >> $report/crossings.txt
      set channel [open $report/crossings.txt a]
    }
  }
}
close $channel
