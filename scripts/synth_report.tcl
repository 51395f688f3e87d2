source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

set out [open $::env(SYNTH_REPORT) w]
set corner WC
set path_count 20000

# resets are unbuffered before placement, so recovery and removal at the
# asynchronous reset pins are not timed here and only data pins are
sta::set_recovery_removal_checks_enabled 0

# cells, area and flops per hierarchy prefix
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set area 0.0
set macros {}
array set unit_cells {}
array set unit_area {}
array set unit_flops {}
array set unit_macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set inst_area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set name [$inst getName]
  set parts [split $name /]
  set is_macro [$master isBlock]
  set is_flop [regexp {DFF|DHL|DLL} [$master getName]]
  incr cells
  set area [expr {$area + $inst_area}]
  if { $is_macro } {
    lappend macros [list $name [$master getName] $inst_area]
  }
  for { set depth 1 } { $depth <= 3 && $depth < [llength $parts] } { incr depth } {
    set prefix [join [lrange $parts 0 [expr {$depth - 1}]] /]
    if { ![info exists unit_cells($prefix)] } {
      set unit_cells($prefix) 0
      set unit_area($prefix) 0.0
      set unit_flops($prefix) 0
      set unit_macros($prefix) 0
    }
    incr unit_cells($prefix)
    set unit_area($prefix) [expr {$unit_area($prefix) + $inst_area}]
    incr unit_flops($prefix) $is_flop
    incr unit_macros($prefix) $is_macro
  }
}

puts $out "section summary"
puts $out "design [$block getName]"
puts $out "corner $corner"
puts $out [format "period %.1f" [get_property [get_clocks clk] period]]
puts $out "cells $cells"
puts $out [format "area %.1f" $area]
puts $out "macros [llength $macros]"

puts $out "section units"
foreach prefix [lsort [array names unit_cells]] {
  puts $out [format "unit %s %d %.1f %d %d" $prefix $unit_cells($prefix) $unit_area($prefix) \
    $unit_flops($prefix) $unit_macros($prefix)]
}

puts $out "section macros"
foreach macro [lsort -index 0 $macros] {
  puts $out [format "macro %s %s %.1f" {*}$macro]
}

puts $out "section timing"
puts $out [format "worst_with_reset %.1f" [sta::worst_slack -max -corner $corner]]

# the reset synchronizer drives every reset and clear through one unbuffered net until the
# reset tree is built at placement, so the paths it launches are left out of the figures below
# a unit synthesized alone takes its reset from the rst_n port, which the same reason covers
if { [info exists ::env(BLOCK)] && $::env(BLOCK) ne "" } {
  set reset_from [get_ports rst_n]
} else {
  set reset_from [get_cells -quiet *reset_sync*]
}
if { [llength $reset_from] == 0 } {
  error "no reset synchronizer or reset port in the netlist"
}
set_false_path -from $reset_from
puts $out [format "worst %.1f" [sta::worst_slack -max -corner $corner]]
puts $out [format "wns %.1f" [sta::worst_negative_slack -max -corner $corner]]
puts $out [format "tns %.1f" [sta::total_negative_slack -max -corner $corner]]
puts $out [format "hold_wns %.1f" [sta::worst_negative_slack -min -corner $corner]]

# worst path to each of the worst endpoints
puts $out "section paths"
set rank 0
foreach path_end [find_timing_paths -path_delay max -corner $corner -group_path_count $path_count \
    -endpoint_path_count 1 -sort_by_slack] {
  incr rank
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [get_property $pin is_port] } {
      continue
    }
    if { [get_property $pin direction] == "output" } {
      incr depth
    }
  }
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts $out [format "path %d %.1f %d %s %s" $rank [get_property $path_end slack] $depth $start $end]
}
puts $out "section end"
close $out
