# hold on the routed design
#
# Hold is repaired after the clock tree and again on global-route parasitics, but the detailed
# route can take part of that back where the clock reaches a macro late. Here hold is timed on the
# parasitics extracted from the routed wires, as the final report times it. Where it fails, hold
# buffers are added with the flow's margin, placed, their nets routed again, and the antennas of
# the new wires repaired as the flow repairs them. The final report times the result again and
# make pnr fails on any negative slack there; the figures printed here are for the log.
define_process_corner -ext_model_index 0 X

# timing reads the extracted parasitics through SPEF, as in the final report
proc iw_extract {} {
  set spef $::env(RESULTS_DIR)/5_2_route_hold.spef
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $spef
  read_spef $spef
}

# worst slack of the constrained paths over every scene, or "" where there is none
proc iw_worst {delay} {
  set worst ""
  foreach scene [get_scenes *] {
    set ends [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1 \
      -endpoint_path_count 1 -sort_by_slack]
    foreach path_end $ends {
      if {[$path_end is_unconstrained]} {
        continue
      }
      set slack [$path_end slack]
      if {$worst == "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  return $worst
}

proc iw_ns {slack} {
  if {$slack == ""} {
    return "none (no constrained path)"
  }
  return "[format %.3f [expr {$slack * 1e9}]] ns"
}

iw_extract
set hold_routed [iw_worst min]
puts "iw route hold: worst hold slack after detailed route [iw_ns $hold_routed]"
if {$hold_routed != "" && $hold_routed < 0} {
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

  # the flow's antenna loop, on the wires routed again
  if {!$::env(SKIP_ANTENNA_REPAIR_POST_DRT) &&
      [env_var_exists_and_non_empty MAX_REPAIR_ANTENNAS_ITER_DRT]} {
    set antenna_iters 1
    if {[repair_antennas]} {
      detailed_route {*}$::all_args
    }
    while {[check_antennas] && $antenna_iters < $::env(MAX_REPAIR_ANTENNAS_ITER_DRT)} {
      repair_antennas
      detailed_route {*}$::all_args
      incr antenna_iters
    }
  }

  iw_extract
  puts "iw route hold: after the repair, worst hold slack [iw_ns [iw_worst min]],\
    worst setup slack [iw_ns [iw_worst max]]"
}
