# run by make pnr-boundary, which sets up the platform variables of the flow
source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
read_verilog $::env(BOUNDARY_NETLIST)
link_design -hier $::env(BOUNDARY_TOP)
read_sdc $::env(BOUNDARY_SDC)

set period [get_property [get_clocks clk] period]

# the reset net is unbuffered before placement, so its timing is left out as in make synth
sta::set_recovery_removal_checks_enabled 0
set reset_cells [get_cells -quiet -hierarchical *reset_sync*]
if { [llength $reset_cells] == 0 } {
  error "no reset synchronizer in the netlist"
}
set_false_path -from $reset_cells

# slang names each instance of a unit after its path, as in rf_fp_mul$rf_falcon_build.u_falcon...
array set instances {}
foreach block_name $::env(BOUNDARY_BLOCKS) {
  set instances($block_name) {}
}
foreach cell [get_cells -hierarchical *] {
  set ref [get_property $cell ref_name]
  set base [lindex [split $ref "\$"] 0]
  if { [info exists instances($base)] } {
    lappend instances($base) $cell
  }
}
foreach block_name $::env(BOUNDARY_BLOCKS) {
  if { [llength $instances($block_name)] == 0 } {
    error "no instance of $block_name in $::env(BOUNDARY_NETLIST)"
  }
}

# leaf pins and top ports on the net of a hierarchical pin, at every level
proc connected_leaves { pin } {
  set leaves {}
  set pins [$pin connected_pin_iterator]
  while { [$pins has_next] } {
    set other [$pins next]
    if { [$other is_leaf] || [$other is_top_level_port] } {
      lappend leaves $other
    }
  }
  $pins finish
  return $leaves
}

# arrival or required times of a pin at one corner, from the reports of OpenSTA
proc corner_times { command pin corner } {
  sta::redirect_string_begin
  set failed [catch { $command $pin -scene $corner -digits 1 } message]
  set text [sta::redirect_string_end]
  if { $failed } {
    error $message
  }
  set rise_fall {}
  foreach line [split $text "\n"] {
    set line [string trim $line]
    if { $line eq "" } {
      continue
    }
    if { ![regexp {^\(\S+ [\^v]\) r (\S+):(\S+) f (\S+):(\S+)$} $line -> rise_min rise_max fall_min fall_max] } {
      error "cannot parse '$line' from $command [get_full_name $pin]"
    }
    lappend rise_fall [list $rise_min $rise_max $fall_min $fall_max]
  }
  return $rise_fall
}

# latest or earliest of the timed values in one column pair
proc pick { rise_fall column which } {
  set result ""
  foreach entry $rise_fall {
    foreach value [list [lindex $entry $column] [lindex $entry [expr {$column + 2}]]] {
      if { ![string is double -strict $value] } {
        continue
      }
      if { $result eq "" || ($which eq "max" && $value > $result) || ($which eq "min" && $value < $result) } {
        set result $value
      }
    }
  }
  return $result
}

proc path_arrival { pin min_max } {
  set corner [expr {$min_max eq "max" ? "WC" : "BC"}]
  set column [expr {$min_max eq "max" ? 1 : 0}]
  return [pick [corner_times sta::report_arrival $pin $corner] $column $min_max]
}

proc path_required { pin min_max } {
  set corner [expr {$min_max eq "max" ? "WC" : "BC"}]
  set column [expr {$min_max eq "max" ? 1 : 0}]
  set which [expr {$min_max eq "max" ? "min" : "max"}]
  return [pick [corner_times sta::report_required $pin $corner] $column $which]
}

sta::find_requireds

proc report_block { out cells period } {
  foreach cell $cells {
    set prefix "[get_full_name $cell]/"
    foreach pin [get_pins -of_objects $cell] {
      set name [get_full_name $pin]
      set port [string range $name [string length $prefix] end]
      if { $port eq "clk" } {
        continue
      }
      set leaves [connected_leaves $pin]
      set direction [get_property $pin direction]
      if { $direction eq "input" } {
        # arrival at the driver of the net, latest at the slow corner and earliest at the fast one
        set arrival_max ""
        set arrival_min ""
        foreach leaf $leaves {
          if { [$leaf is_driver] } {
            set arrival_max [path_arrival $leaf max]
            set arrival_min [path_arrival $leaf min]
          }
        }
        if { $arrival_max eq "" || $arrival_min eq "" } {
          puts $out "input $port none none $name"
        } else {
          puts $out [format "input %s %.1f %.1f %s" $port $arrival_max $arrival_min $name]
        }
      } elseif { $direction eq "output" } {
        # required time at each load outside the unit, tightest for setup and for hold
        set required_max ""
        set required_min ""
        foreach leaf $leaves {
          if { [string first $prefix [get_full_name $leaf]] == 0 } {
            continue
          }
          if { ![$leaf is_load] } {
            continue
          }
          set load_max [path_required $leaf max]
          set load_min [path_required $leaf min]
          if { $load_max ne "" && ($required_max eq "" || $load_max < $required_max) } {
            set required_max $load_max
          }
          if { $load_min ne "" && ($required_min eq "" || $load_min > $required_min) } {
            set required_min $load_min
          }
        }
        if { $required_max eq "" || $required_min eq "" } {
          puts $out "output $port none none $name"
        } else {
          puts $out [format "output %s %.1f %.1f %s" $port [expr {$period - $required_max}] \
            [expr {-$required_min}] $name]
        }
      }
    }
  }
  puts $out "end [llength $cells]"
}

foreach block_name $::env(BOUNDARY_BLOCKS) {
  set out [open $::env(BOUNDARY_DIR)/$block_name.txt w]
  report_block $out $instances($block_name) $period
  close $out
}
