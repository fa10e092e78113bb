# units and their direct submodules kept as modules, for the reports per submodule
set top $::env(DESIGN_NAME)
if {$top == "iw_ofdm_rx"} {
  set parents {}
  foreach unit $::env(IW_UNITS) {
    lappend parents u_$unit
  }
} else {
  set parents [list ""]
}

# instance paths below the top, which slang puts in each module name as name$top.path
set modules [tee -q -s result.string select -list-mod =*]
set path_module [dict create]
foreach module $modules {
  if {[regexp "^\[^\$\]+\\\$[string map {. \\.} $top]\\.(.+)\$" $module -> path]} {
    dict set path_module $path $module
  }
}

# the nearest kept ancestor of a path, or none
proc instance_parent {path path_module} {
  set parts [split $path .]
  for {set count [expr {[llength $parts] - 1}]} {$count > 0} {incr count -1} {
    set prefix [join [lrange $parts 0 [expr {$count - 1}]] .]
    if {[dict exists $path_module $prefix]} {
      return $prefix
    }
  }
  return ""
}

set kept {}
dict for {path module} $path_module {
  set parent [instance_parent $path $path_module]
  if {[lsearch -exact $parents $path] >= 0 || [lsearch -exact $parents $parent] >= 0} {
    lappend kept $module
  }
}
# a module below a unit, laid out at reduced size, may have no submodules of its own
set units {iw_ofdm_rx}
foreach unit $::env(IW_UNITS) {
  lappend units iw_$unit
}
if {[llength $kept] == 0 && [lsearch -exact $units $top] >= 0} {
  error "no unit or submodule of $top found to keep"
}
foreach module $kept {
  select -module $module
  setattr -mod -set keep_hierarchy 1
  select -clear
}
puts "kept [llength $kept] modules below $top"
