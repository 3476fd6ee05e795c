# Sign-off figures of the routed unit, one fact per line, for the report check

set ::signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

proc signoff_line {args} {
  puts $::signoff [join $args " "]
}

# cells and area, fill, decap and tap cells left out
signoff_line section design
set block [ord::get_db_block]
set physical [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {[lsearch -exact $physical $name] >= 0 || [string match {CORE_SPACER*} [$master getType]]
      || [string match {CORE_WELLTAP*} [$master getType]] || [regexp {^(DECAP|FILLER|TAPCELL)} $name]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
signoff_line cells $cells
signoff_line macros $macros
signoff_line area [format %.1f $area]

# Routing. A signal net with two or more pins and no wire is unrouted.
signoff_line section routing
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
signoff_line unrouted $unrouted
signoff_line routed [expr {[design_is_routed] ? "yes" : "no"}]

# Worst slack per corner, clock and check, reset release included. A clock
# with no path of a kind gives none, which the check refuses.
proc worst {paths} {
  set slack none
  foreach path $paths {
    set value [get_property $path slack]
    if {$slack eq "none" || $value < $slack} {
      set slack $value
    }
  }
  if {$slack eq "none"} {
    return none
  }
  return [format %.1f $slack]
}

signoff_line section timing
foreach corner {WC BC} {
  foreach clock [get_clocks *] {
    set name [get_name $clock]
    set async [all_registers -async_pins -clock $name]
    signoff_line slack $corner $name setup [worst [find_timing_paths -path_delay max -to $clock -corner $corner -group_path_count 1 -endpoint_path_count 1]]
    signoff_line slack $corner $name hold [worst [find_timing_paths -path_delay min -to $clock -corner $corner -group_path_count 1 -endpoint_path_count 1]]
    signoff_line slack $corner $name recovery [worst [find_timing_paths -path_delay max -to $async -corner $corner -group_path_count 1 -endpoint_path_count 1]]
    signoff_line slack $corner $name removal [worst [find_timing_paths -path_delay min -to $async -corner $corner -group_path_count 1 -endpoint_path_count 1]]
  }
}
signoff_line section end
close $::signoff
