source $::env(SCRIPTS_DIR)/load.tcl
# a unit that has not finished routing can be reported from its global route or clock tree stage
set stage $::env(PNR_STAGE)
if { $stage eq "route" } {
  load_design 5_route.odb 5_route.sdc
} elseif { $stage eq "grt" } {
  load_design 5_1_grt.odb 5_1_grt.sdc
} elseif { $stage eq "cts" } {
  load_design 4_cts.odb 4_cts.sdc
} else {
  error "PNR_STAGE must be route, grt or cts"
}

# a layout made under earlier port delays can be timed again against the current constraints
set retimed 0
if { [env_var_exists_and_non_empty PNR_RETIME_SDC] } {
  read_sdc $::env(PNR_RETIME_SDC)
  set retimed 1
}

set out [open $::env(PNR_REPORT) w]
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]

# parasitics of the routed wires, the same extraction for both corners
set_propagated_clock [all_clocks]
if { $stage eq "route" } {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef [file rootname $::env(PNR_NETLIST)].spef
  write_spef $spef
  read_spef $spef
} elseif { $stage eq "grt" } {
  estimate_parasitics -global_routing
} else {
  estimate_parasitics -placement
}

# the reset tree exists now, so the reset pins are timed as recovery and removal
sta::set_recovery_removal_checks_enabled 1

# cells without fill, tap and decap, and the area they take in the core
set physical [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical [$master getName]] >= 0 } {
    continue
  }
  incr cells
  incr macros [$master isBlock]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# routed length of the signal and clock nets, from the detailed router's own total,
# because dbWire getLength comes back to Tcl as a pointer
set wire_length 0.0
if { $stage eq "route" } {
  set route_log [file join $::env(LOG_DIR) 5_2_route.log]
  set found 0
  set log [open $route_log r]
  while { [gets $log line] >= 0 } {
    if { [regexp {^Total wire length = ([0-9.]+) um\.$} $line -> length] } {
      set wire_length $length
      set found 1
    }
  }
  close $log
  if { !$found } {
    error "no total wire length in $route_log"
  }
}

puts $out "section summary"
puts $out "design [$block getName]"
puts $out [format "period %.1f" [get_property [get_clocks clk] period]]
puts $out "retimed $retimed"
puts $out "stage $stage"
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area %.1f" $area]
puts $out [format "core_area %.1f" $core_area]
puts $out [format "wire_length %.1f" $wire_length]

# data checks in the clock group, reset pins in the asynchronous group
proc group_slack { group delay corner } {
  set worst ""
  set total 0.0
  foreach path_end [find_timing_paths -path_group $group -path_delay $delay -corner $corner \
      -group_path_count 100000 -endpoint_path_count 1 -slack_max 1e30] {
    set slack [get_property $path_end slack]
    if { $worst eq "" || $slack < $worst } {
      set worst $slack
    }
    if { $slack < 0 } {
      set total [expr {$total + $slack}]
    }
  }
  if { $worst eq "" } {
    error "no $delay paths in group $group at $corner"
  }
  return [list $worst $total]
}

puts $out "section timing"
foreach corner {WC BC} {
  set suffix [string tolower $corner]
  lassign [group_slack clk max $corner] setup_worst setup_tns
  lassign [group_slack clk min $corner] hold_worst hold_tns
  puts $out [format "setup_$suffix %.1f" $setup_worst]
  puts $out [format "setup_tns_$suffix %.1f" $setup_tns]
  puts $out [format "hold_$suffix %.1f" $hold_worst]
  puts $out [format "hold_tns_$suffix %.1f" $hold_tns]
  if { [llength [get_ports -quiet rst_n]] } {
    lassign [group_slack asynchronous max $corner] recovery_worst recovery_tns
    lassign [group_slack asynchronous min $corner] removal_worst removal_tns
    puts $out [format "recovery_$suffix %.1f" $recovery_worst]
    puts $out [format "removal_$suffix %.1f" $removal_worst]
  } else {
    puts $out "recovery_$suffix none"
    puts $out "removal_$suffix none"
  }
}
puts $out "section end"
close $out

write_verilog -remove_cells $physical $::env(PNR_NETLIST)
