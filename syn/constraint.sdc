set clk_period 3000
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port
set design [current_design]

if { $design eq "rf_falcon_build" } {
  set data_inputs [delete_from_list [all_inputs] [list $clk_port [get_ports rst_n]]]
  set data_outputs [all_outputs]

  # the bus fabric and the TRNG register their side of every port
  set_input_delay -max 900 -clock clk $data_inputs
  set_input_delay -min 100 -clock clk $data_inputs
  set_output_delay -max 900 -clock clk $data_outputs
  set_output_delay -min 100 -clock clk $data_outputs

  # rst_n is asynchronous and released through the reset synchronizer
  set_input_delay -max 900 -clock clk [get_ports rst_n]
  set_input_delay -min 100 -clock clk [get_ports rst_n]
  set_false_path -from [get_ports rst_n]

  set_load 5 $data_outputs
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
} elseif { $design in {rf_fp_mul rf_ntt rf_keyx} } {
  set data_inputs [delete_from_list [all_inputs] $clk_port]
  set data_outputs [all_outputs]

  # every port of a laid-out unit has the engine's port budget. rst_n comes from the
  # reset synchronizer and is timed as recovery and removal at the flops it clears.
  set_input_delay -max 900 -clock clk $data_inputs
  set_input_delay -min 100 -clock clk $data_inputs
  set_output_delay -max 900 -clock clk $data_outputs
  set_output_delay -min 100 -clock clk $data_outputs

  set_load 5 $data_outputs
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
} else {
  error "constraint.sdc has no port delays for $design"
}
