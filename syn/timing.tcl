# per-unit cell counts, worst slacks and failing paths from an OpenROAD-flow result
source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(IW_STAGE)
if {$stage == "synth"} {
  load_design 1_synth.odb 1_synth.sdc
} else {
  load_design 6_final.odb 6_final.sdc
}

set report [open $::env(IW_REPORT) w]
set top $::env(DESIGN_NAME)
set block [ord::get_db_block]

proc unit_of {name} {
  set parts [split $name "/"]
  if {[llength $parts] > 1} {
    return [lindex $parts 0]
  }
  return $::env(DESIGN_NAME)
}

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
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -placement
}

# cell counts
array set cells {}
array set macros {}
foreach inst [$block getInsts] {
  set unit [unit_of [$inst getName]]
  if {![info exists cells($unit)]} {
    set cells($unit) 0
    set macros($unit) 0
  }
  incr cells($unit)
  if {[[$inst getMaster] isBlock]} {
    incr macros($unit)
  }
}

# worst setup slack per unit of the endpoint, at the slow corner
set scene [lindex [get_scenes slow] 0]
set ends [find_timing_paths -path_delay max -scenes $scene -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack]
array set worst {}
array set worst_pin {}
array set failing {}
set failing_paths {}
foreach path_end $ends {
  set path [$path_end path]
  set end_pin [get_full_name [$path pin]]
  set start_pin [get_full_name [[$path start_path] pin]]
  set slack [$path_end slack]
  set unit [unit_of $end_pin]
  if {![info exists worst($unit)] || $slack < $worst($unit)} {
    set worst($unit) $slack
    set worst_pin($unit) [$path pin]
  }
  if {$slack < 0} {
    if {![info exists failing($unit)]} {
      set failing($unit) 0
    }
    incr failing($unit)
    lappend failing_paths [list $slack $unit $start_pin $end_pin]
  }
}

# hold at the fast corner, only after clock tree synthesis
set hold_ok 1
if {$stage != "synth"} {
  set fast [lindex [get_scenes fast] 0]
  set hold_end [lindex [find_timing_paths -path_delay min -scenes $fast -group_path_count 1] 0]
  set hold_worst [$hold_end slack]
  puts "MEASURED $top hold worst slack [format %.3f [expr {$hold_worst * 1e9}]] ns"
  puts $report "hold worst slack [format %.3f [expr {$hold_worst * 1e9}]] ns"
  if {$hold_worst < 0} {
    set hold_ok 0
  }
}

set units [lsort [array names cells]]
puts $report "unit cells macros worst_setup_slack_ns failing_endpoints"
foreach unit $units {
  set slack_text "-"
  if {[info exists worst($unit)]} {
    set slack_text [format %.3f [expr {$worst($unit) * 1e9}]]
  }
  set fail_count 0
  if {[info exists failing($unit)]} {
    set fail_count $failing($unit)
  }
  puts "MEASURED $unit cells $cells($unit) macros $macros($unit) worst setup slack $slack_text ns, $fail_count failing endpoints"
  puts $report "$unit $cells($unit) $macros($unit) $slack_text $fail_count"
}

puts $report ""
puts $report "failing endpoints, worst first: slack_ns unit startpoint endpoint"
foreach entry [lsort -real -index 0 $failing_paths] {
  lassign $entry slack unit start_pin end_pin
  puts $report "[format %.3f [expr {$slack * 1e9}]] $unit $start_pin $end_pin"
}

puts $report ""
# worst path of every unit in full
set paths_file $::env(IW_REPORT).paths
file delete -force $paths_file
foreach unit $units {
  if {[info exists worst_pin($unit)]} {
    report_checks -path_delay max -scenes $scene -to $worst_pin($unit) -format full \
      -fields {fanout slew} >> $paths_file
  }
}
close $report

if {[llength $failing_paths] == 0 && $hold_ok} {
  puts "RESULT $stage $top PASS no negative slack at 76.8 MHz"
} else {
  puts "RESULT $stage $top FAIL [llength $failing_paths] endpoints with negative setup slack"
}
