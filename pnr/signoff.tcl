# =============================================================================
# signoff.tcl : checks of the routed design for the report
# =============================================================================

proc signoff_line {handle key args} {
  puts $handle [format "%-24s %s" $key [join $args " "]]
}

proc signoff_is_physical {master} {
  if {[$master isFiller]} {
    return 1
  }
  return [expr {[lsearch -exact {CORE_WELLTAP CORE_SPACER CORE_ANTENNACELL ENDCAP \
    ENDCAP_PRE ENDCAP_POST ENDCAP_TOPLEFT ENDCAP_TOPRIGHT ENDCAP_BOTTOMLEFT \
    ENDCAP_BOTTOMRIGHT} [$master getType]] >= 0}]
}

set signoff_block  [ord::get_db_block]
set signoff_handle [open $::env(REPORTS_DIR)/6_signoff.txt w]

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
set cells 0
set macros 0
set area 0.0
foreach inst [$signoff_block getInsts] {
  set master [$inst getMaster]
  if {[signoff_is_physical $master]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + [$signoff_block dbuAreaToMicrons [$master getArea]]}]
}
set core [$signoff_block getCoreArea]
set core_area [$signoff_block dbuAreaToMicrons [expr {[$core dx] * [$core dy]}]]

signoff_line $signoff_handle cells $cells
signoff_line $signoff_handle macros $macros
signoff_line $signoff_handle area_um2 [format %.1f $area]
signoff_line $signoff_handle core_um2 [format %.1f $core_area]
signoff_line $signoff_handle utilization_pct [format %.2f [expr {100.0 * $area / $core_area}]]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted
set signal_nets 0
set unrouted {}
foreach net [$signoff_block getNets] {
  if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    lappend unrouted [$net getName]
  }
}
signoff_line $signoff_handle signal_nets $signal_nets
signoff_line $signoff_handle unrouted_nets [llength $unrouted]
foreach name [lrange $unrouted 0 19] {
  signoff_line $signoff_handle unrouted_net $name
}

# Router violations from its report, which is empty when none remain
set drc_handle [open $::env(REPORTS_DIR)/5_route_drc.rpt r]
set violations 0
foreach line [split [read $drc_handle] "\n"] {
  if {[string trim $line] eq ""} {
    continue
  } elseif {[string match "violation type:*" $line]} {
    incr violations
  } elseif {![regexp {^\s+(srcs:|bbox|comment:|congestion)} $line]} {
    close $drc_handle
    error "signoff.tcl: line of 5_route_drc.rpt not understood: $line"
  }
}
close $drc_handle
signoff_line $signoff_handle route_violations $violations

# -----------------------------------------------------------------------------
# Timing per corner
# -----------------------------------------------------------------------------
signoff_line $signoff_handle clock_period [get_property [get_clocks clk] period]
signoff_line $signoff_handle recovery_removal_checks $::sta_recovery_removal_checks_enabled
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    signoff_line $signoff_handle "${check}_wns_$corner" \
      [format %.2f [worst_slack -$delay -corner $corner]]
    signoff_line $signoff_handle "${check}_tns_$corner" \
      [format %.2f [total_negative_slack -$delay -corner $corner]]
    set path [lindex [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack] 0]
    if {$path ne ""} {
      signoff_line $signoff_handle "${check}_path_$corner" \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]] \
        [format %.2f [get_property $path slack]]
    }
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      -format full_clock_expanded > $::env(REPORTS_DIR)/6_signoff_${check}_$corner.rpt
  }
  report_check_types -recovery -removal -corner $corner \
    > $::env(REPORTS_DIR)/6_signoff_reset_$corner.rpt
}

close $signoff_handle
