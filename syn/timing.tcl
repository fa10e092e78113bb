# cells, worst slacks and failing endpoints per unit and submodule of an OpenROAD-flow result
source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(IW_STAGE)
set top $::env(DESIGN_NAME)

# A figure that cannot be had ends the run, so that it is never shown as a zero or left out.
proc fail {message} {
  puts "RESULT $::stage $::top FAIL $message"
  exit 1
}

if {$stage == "synth"} {
  load_design 1_synth.odb 1_synth.sdc
} else {
  load_design 6_final.odb 6_final.sdc
}
set block [ord::get_db_block]
set report [open $::env(IW_REPORT) w]

# Before placement the synchronized reset is one unbuffered net of many thousand loads, so paths
# from it are left out and recovery and removal are not checked. Placement buffers it.
if {$stage == "synth"} {
  sta::set_recovery_removal_checks_enabled 0
  if {$top == "iw_ofdm_rx"} {
    set_false_path -from [get_cells u_rst_sync*]
  } else {
    set_false_path -from [get_ports rst_ni]
  }

  # nets of a thousand loads and more come unbuffered from yosys, so buffer them as placement would
  repair_design
} elseif {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  fail "no 6_final.spef"
}

# every port but the clock with its own minimum and maximum delay, as written back by the tool
set sdc_file $::env(IW_REPORT).sdc
write_sdc -no_timestamp $sdc_file
set sdc [open $sdc_file]
array set port_delay {}
while {[gets $sdc line] >= 0} {
  if {[regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports \{([^\}]+)\}\]$} $line \
      -> direction bound port]
      || [regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports ([^ \]\{]+)\]$} $line \
      -> direction bound port]} {
    set port_delay($direction,$bound,$port) 1
  }
}
close $sdc
set clocks {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clocks [get_full_name $source]
  }
}
set missing {}
foreach port [get_ports *] {
  set name [get_full_name $port]
  set direction [expr {[get_property $port direction] == "input" ? "input" : "output"}]
  set bterm [sta::sta_to_db_port $port]
  if {[lsearch -exact $clocks $name] >= 0 || [$bterm getSigType] in {POWER GROUND}} {
    continue
  }
  foreach bound {min max} {
    if {![info exists port_delay($direction,$bound,$name)]} {
      lappend missing "$name $bound"
    }
  }
}
if {[llength $missing] > 0} {
  fail "[llength $missing] port delays missing, first [lindex $missing 0]"
}
puts "MEASURED $stage $top ports [llength [get_ports *]], each but the clock with a minimum and a\
  maximum delay"

# Units are the first level below iw_ofdm_rx and their submodules the second. A unit run has
# its submodules at the first level. Cells outside any kept module are the parent's own.
set depth [expr {$top == "iw_ofdm_rx" ? 2 : 1}]

proc groups_of {instance} {
  set parts [split $instance "/"]
  set groups [list $::top]
  set path ""
  for {set level 0} {$level < $::depth} {incr level} {
    if {[llength $parts] < $level + 2} {
      lappend groups [expr {$path == "" ? "(own)" : "$path/(own)"}]
      return $groups
    }
    set path [join [lrange $parts 0 $level] "/"]
    lappend groups $path
  }
  return $groups
}

# cells with a function, leaving out fill, decap, tap and antenna cells
array set cells {}
array set macros {}
array set members {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL}
      || [string match sg13g2_decap_* [$master getName]]} {
    continue
  }
  set name [string map {\\ ""} [$inst getName]]
  foreach group [groups_of $name] {
    if {![info exists cells($group)]} {
      set cells($group) 0
      set macros($group) 0
    }
    incr cells($group)
    if {[$master isBlock]} {
      incr macros($group)
    }
    lappend members($group) $name
  }
}
if {[array size cells] < 2} {
  fail "no cells in the netlist"
}

# setup at the slow corner, worst path of every endpoint
set slow [lindex [get_scenes slow] 0]
set fast [lindex [get_scenes fast] 0]
if {$slow == "" || $fast == ""} {
  fail "slow or fast scene missing"
}
set ends [find_timing_paths -path_delay max -scenes $slow -group_path_count 100000000 \
  -endpoint_path_count 1 -sort_by_slack]
if {[llength $ends] == 0} {
  fail "no setup paths at the slow corner"
}

array set worst {}
array set worst_end {}
array set worst_pin {}
array set endpoints {}
array set failing {}
set failing_paths {}
foreach path_end $ends {
  set path [$path_end path]
  set end_pin [$path pin]
  set end_name [get_full_name $end_pin]
  set start_name [get_full_name [[$path start_path] pin]]
  set slack [$path_end slack]
  if {[$path_end is_unconstrained] || ![string is double -strict $slack] || abs($slack) > 1e-6} {
    fail "undefined setup slack at $end_name"
  }
  if {[$end_pin is_top_level_port]} {
    set groups [groups_of $end_name]
  } else {
    set groups [groups_of [get_full_name [$end_pin instance]]]
  }
  foreach group $groups {
    if {![info exists worst($group)] || $slack < $worst($group)} {
      set worst($group) $slack
      set worst_end($group) "$end_name from $start_name"
      set worst_pin($group) $end_pin
    }
    incr endpoints($group)
    if {$slack < 0} {
      incr failing($group)
    }
  }
  if {$slack < 0} {
    lappend failing_paths [list $slack [lindex $groups end] $start_name $end_name]
  }
}

# A group without an endpoint of its own takes the worst slack through its cells.
foreach group [array names cells] {
  if {[info exists worst($group)]} {
    continue
  }
  foreach name $members($group) {
    set instance [sta::find_instance $name]
    if {$instance == "NULL" || $instance == ""} {
      fail "cell $name not found in the timing graph"
    }
    foreach pin [get_pins -quiet -of_objects $instance -filter "direction == output"] {
      set slack [get_property $pin slack_max]
      if {[string is double -strict $slack] && abs($slack) < 1e6
          && (![info exists worst($group)] || $slack * 1e-9 < $worst($group))} {
        set worst($group) [expr {$slack * 1e-9}]
        set worst_end($group) "[get_full_name $pin] (through)"
        set worst_pin($group) ""
      }
    }
  }
  if {![info exists worst($group)]} {
    fail "no timed path in $group"
  }
}

proc ns {seconds} {
  return [format %.3f [expr {$seconds * 1e9}]]
}

# per group, the design first
set rows [concat [list $top] [lsort [lsearch -all -inline -not -exact [array names cells] $top]]]
puts $report "group cells macros worst_setup_slack_ns endpoints failing worst_endpoint from startpoint"
foreach group $rows {
  set count_endpoints [expr {[info exists endpoints($group)] ? $endpoints($group) : 0}]
  set count_failing [expr {[info exists failing($group)] ? $failing($group) : 0}]
  set kind [expr {$group == $top ? "design" : ([string match */* $group] ? "submodule" : \
    ($depth == 2 ? "unit" : "submodule"))}]
  if {$group == $top} {
    set label $top
  } else {
    set label "$top $kind $group"
  }
  puts "MEASURED $stage $label cells $cells($group) macros $macros($group)\
    worst setup slack [ns $worst($group)] ns at $worst_end($group),\
    $count_failing of $count_endpoints endpoints failing"
  puts $report "$group $cells($group) $macros($group) [ns $worst($group)] $count_endpoints\
    $count_failing $worst_end($group)"
}

# whole design at both corners after layout, and its routing
set timing_ok [expr {[llength $failing_paths] == 0}]
if {$stage != "synth"} {
  # find_timing_paths returns the worst path of each path group in the order of the groups, so
  # the list is sorted by slack. Without the sort the first group (asynchronous, the recovery and
  # removal checks) stood in for the whole design.
  foreach {name scene delay} [list "setup slow" $slow max "setup fast" $fast max \
      "hold slow" $slow min "hold fast" $fast min] {
    set path_ends [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1 \
      -endpoint_path_count 1 -sort_by_slack]
    if {[llength $path_ends] == 0} {
      fail "no $name path"
    }
    set slack ""
    foreach path_end $path_ends {
      if {[$path_end is_unconstrained]} {
        continue
      }
      set group_slack [$path_end slack]
      set end_name [get_full_name [[$path_end path] pin]]
      if {![string is double -strict $group_slack] || abs($group_slack) > 1e-6} {
        fail "undefined $name slack at $end_name"
      }
      puts $report "$name group worst slack [ns $group_slack] ns, [$path_end check_role] at $end_name"
      if {$slack == "" || $group_slack < $slack} {
        set slack $group_slack
        set worst_name "[$path_end check_role] at $end_name"
      }
    }
    if {$slack == ""} {
      fail "no constrained $name path"
    }
    puts "MEASURED $stage $top $name worst slack [ns $slack] ns, $worst_name"
    puts $report "$name worst slack [ns $slack] ns"
    if {$slack < 0} {
      set timing_ok 0
    }
  }

  # a signal net of two pins or more without wires is unrouted
  set routed 0
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] == "NULL"} {
      incr unrouted
    } else {
      incr routed
    }
  }
  puts "MEASURED $stage $top routed nets $routed, unrouted nets $unrouted"
  puts $report "routed nets $routed"
  puts $report "unrouted nets $unrouted"
}

puts $report ""
puts $report "failing endpoints at the slow corner, worst first: slack_ns group startpoint endpoint"
foreach entry [lsort -real -index 0 $failing_paths] {
  lassign $entry slack group start_name end_name
  puts $report "[ns $slack] $group $start_name $end_name"
}
close $report

# worst path of every group in full
set paths_file $::env(IW_REPORT).paths
file delete -force $paths_file
foreach group $rows {
  if {$worst_pin($group) != ""} {
    report_checks -path_delay max -scenes $slow -to $worst_pin($group) -format full \
      -fields {fanout slew} >> $paths_file
  }
}

if {$timing_ok} {
  puts "RESULT $stage $top PASS no negative slack at 76.8 MHz"
} elseif {[llength $failing_paths] > 0} {
  puts "RESULT $stage $top FAIL [llength $failing_paths] endpoints with negative setup slack\
    at the slow corner"
} else {
  puts "RESULT $stage $top FAIL negative slack at the fast corner or in hold"
}
