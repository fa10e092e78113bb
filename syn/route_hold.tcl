# hold on the routed design
#
# Hold is repaired after the clock tree and again on global-route parasitics, but the detailed
# route can take part of that back where the clock reaches a macro late. Here hold is timed on the
# parasitics extracted from the routed wires, as the final report times it. Where it fails, hold
# buffers are added with the flow's margin, placed, and their nets routed again.
define_process_corner -ext_model_index 0 X

# timing reads the extracted parasitics through SPEF, as in the final report
proc iw_extract {} {
  set spef $::env(RESULTS_DIR)/5_2_route_hold.spef
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $spef
  read_spef $spef
}

proc iw_worst_hold {} {
  set worst 1.0
  foreach scene [get_scenes *] {
    set ends [find_timing_paths -path_delay min -scenes $scene -group_path_count 1 \
      -endpoint_path_count 1 -sort_by_slack]
    foreach path_end $ends {
      if {![$path_end is_unconstrained] && [$path_end slack] < $worst} {
        set worst [$path_end slack]
      }
    }
  }
  return $worst
}

iw_extract
set hold_routed [iw_worst_hold]
puts "iw route hold: worst hold slack after detailed route [format %.3f [expr {$hold_routed * 1e9}]] ns"
if {$hold_routed < 0} {
  set block [ord::get_db_block]
  array set place_before {}
  foreach inst [$block getInsts] {
    set place_before([$inst getName]) [$inst getLocation]
  }

  global_route -start_incremental
  repair_timing -hold -hold_margin $::env(IW_HOLD_SLACK_MARGIN) \
    -setup_margin $::env(IW_SETUP_SLACK_MARGIN) -verbose
  detailed_placement
  global_route -end_incremental

  # wires of every net that touches a new or moved cell are routed again
  array set net_done {}
  foreach inst [$block getInsts] {
    set name [$inst getName]
    if {[info exists place_before($name)] && $place_before($name) == [$inst getLocation]} {
      continue
    }
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if {$net == "NULL" || [$net isSpecial] || [info exists net_done([$net getName])]} {
        continue
      }
      set net_done([$net getName]) 1
      set wire [$net getWire]
      if {$wire != "NULL"} {
        odb::dbWire_destroy $wire
      }
    }
  }
  puts "iw route hold: [array size net_done] nets routed again"
  detailed_route {*}$::all_args

  iw_extract
  puts "iw route hold: worst hold slack after the repair\
    [format %.3f [expr {[iw_worst_hold] * 1e9}]] ns"
}
