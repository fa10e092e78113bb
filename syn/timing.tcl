# cells, worst slacks and failing endpoints per unit and submodule of an OpenROAD-flow result
source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(IW_STAGE)
set top $::env(DESIGN_NAME)

# first line that is in one sorted list and not in the other
proc first_difference {a b} {
  foreach line $a {
    if {[lsearch -exact $b $line] < 0} {
      return [list "carried: $line"]
    }
  }
  foreach line $b {
    if {[lsearch -exact $a $line] < 0} {
      return [list "project: $line"]
    }
  }
  return [list "the same lines, repeated a different number of times"]
}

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

# The clock, its uncertainties, the port delays, the drive and the load are those of
# syn/constraint.sdc: the constraints that the database carries are written out, the project's
# are read on top of them and written again, and the two must agree line for line.
proc constraint_lines {file} {
  set lines {}
  set handle [open $file]
  foreach line [split [string map [list "\\\n" " "] [read $handle]] "\n"] {
    if {[regexp {^(create_clock|set_clock_uncertainty|set_(input|output)_delay|set_load)\M} $line]
        || [regexp {^(set_driving_cell|set_input_transition)\M} $line]} {
      lappend lines $line
    }
  }
  close $handle
  return [lsort $lines]
}
write_sdc -no_timestamp $::env(IW_REPORT).carried.sdc
read_sdc $::env(IW_ROOT)/syn/constraint.sdc
write_sdc -no_timestamp $::env(IW_REPORT).project.sdc
set carried [constraint_lines $::env(IW_REPORT).carried.sdc]
set project [constraint_lines $::env(IW_REPORT).project.sdc]
if {[llength $project] == 0 || [lsearch -glob $project create_clock*] < 0} {
  fail "no clock in the constraints of syn/constraint.sdc"
}
if {$carried != $project} {
  set differ [lindex [first_difference $carried $project] 0]
  fail "constraints of the database differ from syn/constraint.sdc, first at: $differ"
}
puts "MEASURED $stage $top constraints equal to syn/constraint.sdc,\
  [llength $project] clock, delay, drive and load lines"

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

  # Hold is repaired here as the layout flow repairs it after the clock tree, but without its
  # margin, which is meant for the parasitics of a layout. Setup is timed after the buffers, and
  # hold at both corners, since the macros need more hold time at the slow one.
  array set hold_before {}
  foreach scene [concat [get_scenes slow] [get_scenes fast]] {
    foreach path_end [find_timing_paths -path_delay min -scenes $scene \
        -group_path_count 100000000 -endpoint_path_count 1 -slack_max 0 -sort_by_slack] {
      if {[$path_end is_unconstrained]} {
        continue
      }
      set end_name [get_full_name [[$path_end path] pin]]
      set slack [$path_end slack]
      if {![info exists hold_before($end_name)] || $slack < $hold_before($end_name)} {
        set hold_before($end_name) $slack
      }
    }
  }
  set hold_worst ""
  foreach {end_name slack} [array get hold_before] {
    if {$hold_worst == "" || $slack < $hold_worst} {
      set hold_worst $slack
    }
  }
  array set cell_before {}
  foreach inst [$block getInsts] {
    set cell_before([$inst getName]) 1
  }
  repair_timing -hold -hold_margin 0 -setup_margin $::env(SETUP_SLACK_MARGIN)
  # the cells that the repair added are left out of the groups and the paths between units
  array set repair_cell {}
  foreach inst [$block getInsts] {
    if {![info exists cell_before([$inst getName])]} {
      set repair_cell([string map {\\ ""} [$inst getName]]) 1
    }
  }
  set hold_worst_text [expr {$hold_worst == "" ? "none" : \
    "[format %.3f [expr {$hold_worst * 1e9}]] ns"}]
  puts "MEASURED $stage $top hold before repair [array size hold_before] endpoints failing at the\
    slow or fast corner, worst $hold_worst_text, repaired with [array size repair_cell] buffers"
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
array set flops {}
array set macros {}
array set members {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL}
      || [string match sg13g2_decap_* [$master getName]]} {
    continue
  }
  set name [string map {\\ ""} [$inst getName]]
  if {[info exists repair_cell($name)]} {
    continue
  }
  foreach group [groups_of $name] {
    if {![info exists cells($group)]} {
      set cells($group) 0
      set flops($group) 0
      set macros($group) 0
    }
    incr cells($group)
    if {[$master isBlock]} {
      incr macros($group)
    } elseif {[$master isSequential]} {
      incr flops($group)
    }
    lappend members($group) $name
  }
}
if {[array size cells] < 2} {
  fail "no cells in the netlist"
}

set slow [lindex [get_scenes slow] 0]
set fast [lindex [get_scenes fast] 0]
if {$slow == "" || $fast == ""} {
  fail "slow or fast scene missing"
}

# hold is read from the fast Liberty files, which the flow loads for the fast scene only
set fast_libs {}
foreach lib_file $::env(FAST_LIB_FILES) {
  if {![string match *fast* [file tail $lib_file]]} {
    fail "fast corner reads [file tail $lib_file]"
  }
  lappend fast_libs [file rootname [file tail $lib_file]]
}
if {[llength [get_libs -quiet sg13g2_stdcell_fast_1p32V_m40C]] != 1} {
  fail "fast standard-cell library not loaded"
}
puts "MEASURED $stage $top hold at the fast corner from [lindex $fast_libs 0] and\
  [expr {[llength $fast_libs] - 1}] fast macro libraries"

# Worst path into every endpoint, setup at the slow corner and hold at the fast corner, by group.
# An endpoint belongs to the groups of its cell, and an output port to the design's own.
array set worst {}
array set worst_end {}
array set worst_pin {}
array set endpoints {}
array set failing {}
array set setup_slack {}
set failing_paths {}
proc endpoint_slacks {check corner scene delay} {
  set ends [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 100000000 \
    -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    fail "no $check paths at the $corner corner"
  }
  foreach path_end $ends {
    set path [$path_end path]
    set end_pin [$path pin]
    set end_name [get_full_name $end_pin]
    set start_name [get_full_name [[$path start_path] pin]]
    set slack [$path_end slack]
    if {[$path_end is_unconstrained] || ![string is double -strict $slack] || abs($slack) > 1e-6} {
      fail "undefined $check slack at $end_name"
    }
    if {[$end_pin is_top_level_port]} {
      set groups [groups_of $end_name]
    } else {
      set groups [groups_of [get_full_name [$end_pin instance]]]
    }
    foreach group $groups {
      set key $check,$group
      if {![info exists ::worst($key)] || $slack < $::worst($key)} {
        set ::worst($key) $slack
        set ::worst_end($key) "$end_name from $start_name"
        set ::worst_pin($key) $end_pin
      }
      incr ::endpoints($key)
      if {$slack < 0} {
        incr ::failing($key)
      }
    }
    if {$check == "setup"} {
      set ::setup_slack($end_name) $slack
    }
    if {$slack < 0} {
      lappend ::failing_paths [list $check $slack [lindex $groups end] $start_name $end_name]
    }
  }
}
endpoint_slacks setup slow $slow max
endpoint_slacks hold fast $fast min

# Hold repair delays the path into the endpoint, which costs at least the same delay at the slow
# corner, so an endpoint with less setup slack than its hold shortfall and the flow's margin
# cannot be repaired there.
set margin [expr {$::env(HOLD_SLACK_MARGIN) * 1e-9}]
set unrepairable {}
foreach entry $failing_paths {
  lassign $entry check slack group start_name end_name
  if {$check != "hold"} {
    continue
  }
  if {![info exists setup_slack($end_name)]} {
    fail "no setup path into the hold endpoint $end_name"
  }
  if {$setup_slack($end_name) < $margin - $slack} {
    lappend unrepairable [list $slack $setup_slack($end_name) $group $start_name $end_name]
  }
}
set hold_count [llength [lsearch -all -index 0 $failing_paths hold]]
puts "MEASURED $stage $top hold failing at [expr {$hold_count - [llength $unrepairable]}]\
  endpoints with setup slack for the repair, at [llength $unrepairable] without"

# A group without an endpoint of its own takes the worst slack through its cells.
foreach group [array names cells] {
  foreach {check property} {setup slack_max hold slack_min} {
    set key $check,$group
    if {[info exists worst($key)]} {
      continue
    }
    foreach name $members($group) {
      set instance [sta::find_instance $name]
      if {$instance == "NULL" || $instance == ""} {
        fail "cell $name not found in the timing graph"
      }
      foreach pin [get_pins -quiet -of_objects $instance -filter "direction == output"] {
        set slack [get_property $pin $property]
        if {[string is double -strict $slack] && abs($slack) < 1e6
            && (![info exists worst($key)] || $slack * 1e-9 < $worst($key))} {
          set worst($key) [expr {$slack * 1e-9}]
          set worst_end($key) "[get_full_name $pin] (through)"
          set worst_pin($key) ""
        }
      }
    }
    if {![info exists worst($key)]} {
      fail "no timed $check path in $group"
    }
  }
}

proc ns {seconds} {
  return [format %.3f [expr {$seconds * 1e9}]]
}

# per group, the design first
set rows [concat [list $top] [lsort [lsearch -all -inline -not -exact [array names cells] $top]]]
puts $report "group cells flops macros worst_setup_slack_ns endpoints failing worst_hold_slack_ns\
  endpoints failing worst_setup_endpoint from startpoint; worst_hold_endpoint from startpoint"
foreach group $rows {
  set figures {}
  set columns {}
  foreach check {setup hold} {
    set key $check,$group
    set count_endpoints [expr {[info exists endpoints($key)] ? $endpoints($key) : 0}]
    set count_failing [expr {[info exists failing($key)] ? $failing($key) : 0}]
    lappend figures "worst $check slack [ns $worst($key)] ns at $worst_end($key),\
      $count_failing of $count_endpoints endpoints failing"
    lappend columns [ns $worst($key)] $count_endpoints $count_failing
  }
  set kind [expr {$group == $top ? "design" : ([string match */* $group] ? "submodule" : \
    ($depth == 2 ? "unit" : "submodule"))}]
  if {$group == $top} {
    set label $top
  } else {
    set label "$top $kind $group"
  }
  puts "MEASURED $stage $label cells $cells($group) flops $flops($group) macros $macros($group)\
    [join $figures {; }]"
  puts $report "$group $cells($group) $flops($group) $macros($group) [join $columns]\
    $worst_end(setup,$group); $worst_end(hold,$group)"
}

# Paths between units, at the top only. A path that leaves a unit passes the driver of a net of
# the top level, so the worst path through the drivers of each unit's outgoing nets is taken into
# every endpoint, and kept where the endpoint is in another unit or the top's own logic.
if {$depth == 2} {
  array set out_pins {}
  array set driver_seen {}
  set clock_nets {}
  foreach clock_name $clocks {
    set bterm [$block findBTerm $clock_name]
    if {$bterm != "NULL"} {
      lappend clock_nets [[$bterm getNet] getName]
    }
  }
  foreach net [$block getNets] {
    set net_name [$net getName]
    if {[string first / $net_name] >= 0 || [$net getSigType] in {POWER GROUND}
        || [lsearch -exact $clock_nets $net_name] >= 0} {
      continue
    }
    set driver ""
    set sinks {}
    foreach iterm [$net getITerms] {
      set instance_name [string map {\\ ""} [[$iterm getInst] getName]]
      set unit [lindex [groups_of $instance_name] 1]
      if {[$iterm isOutputSignal]} {
        set driver [list $unit $instance_name]
      } else {
        lappend sinks $unit
      }
    }
    foreach bterm [$net getBTerms] {
      if {[$bterm getIoType] == "INPUT"} {
        set driver [list (ports) ""]
      } else {
        lappend sinks (own)
      }
    }
    if {$driver == "" || [llength [lsearch -all -inline -not -exact $sinks [lindex $driver 0]]] == 0} {
      continue
    }
    # every output of the driving cell, because a path through another output can reach other
    # units only through a net that is in the set as well
    lassign $driver unit instance_name
    if {[info exists repair_cell($instance_name)]} {
      continue
    }
    if {$unit != "(ports)" && ![info exists driver_seen($instance_name)]} {
      set driver_seen($instance_name) 1
      set instance [sta::find_instance $instance_name]
      if {$instance == "NULL" || $instance == ""} {
        fail "cell $instance_name not found in the timing graph"
      }
      lappend out_pins($unit) {*}[get_pins -of_objects $instance -filter "direction == output"]
    }
  }
  set out_pins((ports)) [all_inputs -no_clocks]
  if {[array size out_pins] < 2} {
    fail "no net between units"
  }

  puts $report ""
  puts $report "paths between units: check from to worst_slack_ns endpoints failing endpoint from startpoint"
  foreach source [lsort [array names out_pins]] {
    foreach {check scene delay} [list setup $slow max hold $fast min] {
      set option [expr {$source == "(ports)" ? "-from" : "-through"}]
      set ends [find_timing_paths $option $out_pins($source) -path_delay $delay -scenes $scene \
        -group_path_count 100000000 -endpoint_path_count 1 -sort_by_slack]
      array unset cross
      foreach path_end $ends {
        if {[$path_end is_unconstrained]} {
          continue
        }
        set path [$path_end path]
        set end_pin [$path pin]
        set end_name [get_full_name $end_pin]
        if {[$end_pin is_top_level_port]} {
          set target (own)
        } else {
          set target [lindex [groups_of [get_full_name [$end_pin instance]]] 1]
        }
        if {$target == $source} {
          continue
        }
        set slack [$path_end slack]
        if {![string is double -strict $slack] || abs($slack) > 1e-6} {
          fail "undefined $check slack at $end_name"
        }
        if {![info exists cross($target)] || $slack < [lindex $cross($target) 0]} {
          set count [expr {[info exists cross($target)] ? [lindex $cross($target) 1] : 0}]
          set fails [expr {[info exists cross($target)] ? [lindex $cross($target) 2] : 0}]
          set cross($target) [list $slack $count $fails \
            "$end_name from [get_full_name [[$path start_path] pin]]"]
        }
        lset cross($target) 1 [expr {[lindex $cross($target) 1] + 1}]
        if {$slack < 0} {
          lset cross($target) 2 [expr {[lindex $cross($target) 2] + 1}]
        }
      }
      foreach target [lsort [array names cross]] {
        lassign $cross($target) slack count fails where
        puts "MEASURED $stage $top between $source and $target worst $check slack [ns $slack] ns\
          at $where, $fails of $count endpoints failing"
        puts $report "$check $source $target [ns $slack] $count $fails $where"
      }
    }
  }
}

# whole design at both corners, and after layout its routing
set timing_ok [expr {[llength $failing_paths] == 0}]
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

if {$stage != "synth"} {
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
puts $report "failing endpoints, setup at the slow corner and hold at the fast corner, worst first:\
  check slack_ns group startpoint endpoint"
foreach entry [lsort -real -index 1 $failing_paths] {
  lassign $entry check slack group start_name end_name
  puts $report "$check [ns $slack] $group $start_name $end_name"
}
puts $report ""
puts $report "hold failures without setup slack for the repair: hold_slack_ns setup_slack_ns group\
  startpoint endpoint"
foreach entry [lsort -real -index 0 $unrepairable] {
  lassign $entry slack slack_setup group start_name end_name
  puts $report "[ns $slack] [ns $slack_setup] $group $start_name $end_name"
}
close $report

# worst path of every group in full
set paths_file $::env(IW_REPORT).paths
file delete -force $paths_file
foreach group $rows {
  foreach {check scene delay} [list setup $slow max hold $fast min] {
    if {$worst_pin($check,$group) != ""} {
      report_checks -path_delay $delay -scenes $scene -to $worst_pin($check,$group) -format full \
        -fields {fanout slew} >> $paths_file
    }
  }
}

# Paths from an input port to an output port without a flop, before placement. The false path
# of rst_ni is taken off first, because a reset that reaches an output without a flop is such a
# path too. This comes last, since the exception is not put back. Paths through the clear pins
# of flops are not timed (sta_preset_clear_arcs_enabled), so a reset into flops is not one.
set through_pairs {}
if {$stage == "synth"} {
  if {[llength [get_ports -quiet rst_ni]] == 1} {
    unset_path_exceptions -from [get_ports rst_ni]
  }
  if {$sta_preset_clear_arcs_enabled} {
    fail "paths through preset and clear pins are enabled"
  }

  # no exception left that could hide a path between ports
  set sdc_file $::env(IW_REPORT).through.sdc
  write_sdc -no_timestamp $sdc_file
  set sdc [open $sdc_file]
  set commands [split [string map [list "\\\n" " "] [read $sdc]] "\n"]
  close $sdc
  foreach line $commands {
    if {[regexp {^set_(disable_timing|false_path|multicycle_path|max_delay|min_delay)} $line]
        && ![regexp {^set_false_path\s+-from\s} $line]
        || [regexp {^set_false_path} $line]
        && [regexp {get_ports|get_pins|get_nets|through|-to\M|_to\M} $line]} {
      fail "exception left for the port-to-port check: $line"
    }
  }

  set limit 1000
  set ends [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] -unconstrained \
    -path_delay max -scenes $slow -group_path_count 100000000 -endpoint_path_count $limit \
    -unique_paths_to_endpoint -sort_by_slack]
  array set pair_seen {}
  array set paths_per_end {}
  set through_inputs {}
  set through_outputs {}
  set worst_through ""
  foreach path_end $ends {
    set path [$path_end path]
    set end_name [get_full_name [$path pin]]
    set start_name [get_full_name [[$path start_path] pin]]
    incr paths_per_end($end_name)
    if {[info exists pair_seen($start_name,$end_name)]} {
      continue
    }
    set pair_seen($start_name,$end_name) 1
    lappend through_pairs [list [$path_end slack] [$path arrival] $start_name $end_name]
    lappend through_inputs $start_name
    lappend through_outputs $end_name
    if {$worst_through == ""} {
      set worst_through "slack [ns [$path_end slack]] ns, delay [ns [$path arrival]] ns with\
        the input delay, from $start_name to $end_name"
    }
  }
  set saturated 0
  foreach {end_name count} [array get paths_per_end] {
    if {$count >= $limit} {
      incr saturated
    }
  }
  set through_inputs [lsort -unique $through_inputs]
  set through_outputs [lsort -unique $through_outputs]
  if {[llength $through_pairs] == 0} {
    puts "MEASURED $stage $top port-to-port paths 0"
  } else {
    puts "MEASURED $stage $top port-to-port paths [llength $through_pairs]\
      [expr {$saturated > 0 ? "or more " : ""}]input-output pairs, into\
      [llength $through_outputs] outputs from [llength $through_inputs] inputs, worst\
      $worst_through"
  }
  set report [open $::env(IW_REPORT) a]
  puts $report ""
  puts $report "port-to-port paths, the worst of each input-output pair: slack_ns delay_ns input output"
  foreach entry $through_pairs {
    lassign $entry slack arrival start_name end_name
    puts $report "[ns $slack] [ns $arrival] $start_name $end_name"
  }
  close $report
}

set setup_failing [llength [lsearch -all -index 0 $failing_paths setup]]
set hold_failing [llength [lsearch -all -index 0 $failing_paths hold]]
set through_text [expr {[llength $through_pairs] > 0 ? \
  ", [llength $through_pairs] port-to-port paths" : ""}]
if {$timing_ok && [llength $through_pairs] == 0} {
  puts "RESULT $stage $top PASS no negative slack at 76.8 MHz"
} elseif {[llength $failing_paths] > 0} {
  puts "RESULT $stage $top FAIL $setup_failing endpoints with negative setup slack at the slow\
    corner, $hold_failing with negative hold slack at the fast corner$through_text"
} elseif {$timing_ok} {
  puts "RESULT $stage $top FAIL [llength $through_pairs] port-to-port paths"
} else {
  puts "RESULT $stage $top FAIL negative slack at the fast corner or in hold$through_text"
}
