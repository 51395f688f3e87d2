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

  # every port of a laid-out unit starts with the engine's port budget. rst_n comes from the
  # reset synchronizer and is timed as recovery and removal at the flops it clears.
  set_input_delay -max 900 -clock clk $data_inputs
  set_input_delay -min 100 -clock clk $data_inputs
  set_output_delay -max 900 -clock clk $data_outputs
  set_output_delay -min 100 -clock clk $data_outputs

  set_load 5 $data_outputs
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

  # arrival and required times at the unit's boundary in the whole-engine synthesis, written by
  # make pnr-boundary: the latest over every instance and bit at WC for -max, the earliest at BC for -min.
  # rf_ntt is flattened into its parent by that synthesis, so it keeps the port budget above.
  if { $design eq "rf_fp_mul" } {
    # clear: max at u_falcon.u_fctx/u_sampz/g_lane[0].u_lane/u_fmul.u_mul/clear, min at u_falcon.u_fctx/u_sampz/g_lane[0].u_lane/u_fmul.u_mul/clear
    set_input_delay -max 940 -clock clk [get_ports clear]
    set_input_delay -min 132 -clock clk [get_ports clear]
    # y: max at u_falcon.u_fctx/u_sampz/g_lane[0].u_lane/u_fmul.u_mul/y[54], min at u_falcon.u_fctx/u_fpu/g_pipe[0].u_pipe/g_mul[0].u_mul/y[53]
    set_output_delay -max 1783 -clock clk [get_ports y]
    set_output_delay -min 32 -clock clk [get_ports y]
    # b: max at u_falcon.u_fctx/u_sampz/g_lane[0].u_lane/u_fmul.u_mul/b[54], min at u_falcon.u_fctx/u_sampz/g_lane[0].u_lane/u_fmul.u_mul/b[58]
    set_input_delay -max 590 -clock clk [get_ports b]
    set_input_delay -min 67 -clock clk [get_ports b]
    # a: max at u_falcon.u_fctx/u_sampz/g_lane[0].u_lane/u_fmul.u_mul/a[54], min at u_falcon.u_fctx/u_fpu/g_pipe[0].u_pipe/g_mul[2].u_mul/a[58]
    set_input_delay -max 829 -clock clk [get_ports a]
    set_input_delay -min 58 -clock clk [get_ports a]
  } elseif { $design eq "rf_keyx" } {
    # leaf_rsp: max at u_falcon.u_fctx/u_keyx/leaf_rsp[126], min at u_falcon.u_fctx/u_keyx/leaf_rsp[11]
    set_input_delay -max 109 -clock clk [get_ports leaf_rsp]
    set_input_delay -min 46 -clock clk [get_ports leaf_rsp]
    # leaf_rsp_valid: max at u_falcon.u_fctx/u_keyx/leaf_rsp_valid, min at u_falcon.u_fctx/u_keyx/leaf_rsp_valid
    set_input_delay -max 484 -clock clk [get_ports leaf_rsp_valid]
    set_input_delay -min 55 -clock clk [get_ports leaf_rsp_valid]
    # pass_done_tag: max at u_falcon.u_fctx/u_keyx/pass_done_tag[0], min at u_falcon.u_fctx/u_keyx/pass_done_tag[0]
    set_input_delay -max 208 -clock clk [get_ports pass_done_tag]
    set_input_delay -min 52 -clock clk [get_ports pass_done_tag]
    # spg_state: max at u_falcon.u_fctx/u_keyx/spg_state[139], min at u_falcon.u_fctx/u_keyx/spg_state[1089]
    set_input_delay -max 138 -clock clk [get_ports spg_state]
    set_input_delay -min 43 -clock clk [get_ports spg_state]
    # kill: max at u_falcon.u_fctx/u_keyx/kill, min at u_falcon.u_fctx/u_keyx/kill
    set_input_delay -max 781 -clock clk [get_ports kill]
    set_input_delay -min 104 -clock clk [get_ports kill]
    # start: max at u_falcon.u_fctx/u_keyx/start, min at u_falcon.u_fctx/u_keyx/start
    set_input_delay -max 93 -clock clk [get_ports start]
    set_input_delay -min 40 -clock clk [get_ports start]
    # pass_cmd: max at u_falcon.u_fctx/u_keyx/pass_cmd[159], min at u_falcon.u_fctx/u_keyx/pass_cmd[114], 20 of 167 bits untimed
    set_output_delay -max 737 -clock clk [get_ports pass_cmd]
    set_output_delay -min 69 -clock clk [get_ports pass_cmd]
    # leaf_req: max at u_falcon.u_fctx/u_keyx/leaf_req[139], min at u_falcon.u_fctx/u_keyx/leaf_req[0], 2 of 144 bits untimed
    set_output_delay -max 1598 -clock clk [get_ports leaf_req]
    set_output_delay -min 32 -clock clk [get_ports leaf_req]
    # leaf_ready: max at u_falcon.u_fctx/u_keyx/leaf_ready, min at u_falcon.u_fctx/u_keyx/leaf_ready
    set_input_delay -max 1976 -clock clk [get_ports leaf_ready]
    set_input_delay -min 124 -clock clk [get_ports leaf_ready]
    # leaf_valid: max at u_falcon.u_fctx/u_keyx/leaf_valid, min at u_falcon.u_fctx/u_keyx/leaf_valid
    set_output_delay -max 810 -clock clk [get_ports leaf_valid]
    set_output_delay -min 62 -clock clk [get_ports leaf_valid]
    # pass_valid: max at u_falcon.u_fctx/u_keyx/pass_valid, min at u_falcon.u_fctx/u_keyx/pass_valid
    set_output_delay -max 758 -clock clk [get_ports pass_valid]
    set_output_delay -min 32 -clock clk [get_ports pass_valid]
    # pass_done: max at u_falcon.u_fctx/u_keyx/pass_done, min at u_falcon.u_fctx/u_keyx/pass_done
    set_input_delay -max 336 -clock clk [get_ports pass_done]
    set_input_delay -min 79 -clock clk [get_ports pass_done]
    # pass_ready: max at u_falcon.u_fctx/u_keyx/pass_ready, min at u_falcon.u_fctx/u_keyx/pass_ready
    set_input_delay -max 826 -clock clk [get_ports pass_ready]
    set_input_delay -min 116 -clock clk [get_ports pass_ready]
    # dma_idle: max at u_falcon.u_fctx/u_keyx/dma_idle, min at u_falcon.u_fctx/u_keyx/dma_idle
    set_input_delay -max 370 -clock clk [get_ports dma_idle]
    set_input_delay -min 59 -clock clk [get_ports dma_idle]
    # dma_beat: max at u_falcon.u_fctx/u_keyx/dma_beat[3], min at u_falcon.u_fctx/u_keyx/dma_beat[0]
    set_input_delay -max 107 -clock clk [get_ports dma_beat]
    set_input_delay -min 44 -clock clk [get_ports dma_beat]
    # dma_beat_ready: max at u_falcon.u_fctx/u_keyx/dma_beat_ready, min at u_falcon.u_fctx/u_keyx/dma_beat_ready
    set_output_delay -max 388 -clock clk [get_ports dma_beat_ready]
    set_output_delay -min 88 -clock clk [get_ports dma_beat_ready]
    # dma_beat_valid: max at u_falcon.u_fctx/u_keyx/dma_beat_valid, min at u_falcon.u_fctx/u_keyx/dma_beat_valid
    set_input_delay -max 659 -clock clk [get_ports dma_beat_valid]
    set_input_delay -min 127 -clock clk [get_ports dma_beat_valid]
    # dma_cmd: max at u_falcon.u_fctx/u_keyx/dma_cmd[7], min at u_falcon.u_fctx/u_keyx/dma_cmd[90], 19 of 96 bits untimed
    set_output_delay -max 796 -clock clk [get_ports dma_cmd]
    set_output_delay -min 31 -clock clk [get_ports dma_cmd]
    # dma_cmd_ready: max at u_falcon.u_fctx/u_keyx/dma_cmd_ready, min at u_falcon.u_fctx/u_keyx/dma_cmd_ready
    set_input_delay -max 477 -clock clk [get_ports dma_cmd_ready]
    set_input_delay -min 74 -clock clk [get_ports dma_cmd_ready]
    # dma_cmd_valid: max at u_falcon.u_fctx/u_keyx/dma_cmd_valid, min at u_falcon.u_fctx/u_keyx/dma_cmd_valid
    set_output_delay -max 534 -clock clk [get_ports dma_cmd_valid]
    set_output_delay -min 76 -clock clk [get_ports dma_cmd_valid]
    # coef: max at u_falcon.u_fctx/u_keyx/coef[32], min at u_falcon.u_fctx/u_keyx/coef[5], 1 of 33 bits untimed
    set_output_delay -max 1093 -clock clk [get_ports coef]
    set_output_delay -min 71 -clock clk [get_ports coef]
    # coef_ready: max at u_falcon.u_fctx/u_keyx/coef_ready, min at u_falcon.u_fctx/u_keyx/coef_ready
    set_input_delay -max 480 -clock clk [get_ports coef_ready]
    set_input_delay -min 94 -clock clk [get_ports coef_ready]
    # coef_valid: max at u_falcon.u_fctx/u_keyx/coef_valid, min at u_falcon.u_fctx/u_keyx/coef_valid
    set_output_delay -max 638 -clock clk [get_ports coef_valid]
    set_output_delay -min 85 -clock clk [get_ports coef_valid]
    # ntt_store: max at u_falcon.u_fctx/u_keyx/ntt_store[15], min at u_falcon.u_fctx/u_keyx/ntt_store[15]
    set_input_delay -max 316 -clock clk [get_ports ntt_store]
    set_input_delay -min 60 -clock clk [get_ports ntt_store]
    # ntt_store_ready: max at u_falcon.u_fctx/u_keyx/ntt_store_ready, min at u_falcon.u_fctx/u_keyx/ntt_store_ready
    set_output_delay -max 500 -clock clk [get_ports ntt_store_ready]
    set_output_delay -min 21 -clock clk [get_ports ntt_store_ready]
    # ntt_store_valid: max at u_falcon.u_fctx/u_keyx/ntt_store_valid, min at u_falcon.u_fctx/u_keyx/ntt_store_valid
    set_input_delay -max 484 -clock clk [get_ports ntt_store_valid]
    set_input_delay -min 74 -clock clk [get_ports ntt_store_valid]
    # ntt_load: max at u_falcon.u_fctx/u_keyx/ntt_load[6], min at u_falcon.u_fctx/u_keyx/ntt_load[0]
    set_output_delay -max 1408 -clock clk [get_ports ntt_load]
    set_output_delay -min 27 -clock clk [get_ports ntt_load]
    # ntt_load_ready: max at u_falcon.u_fctx/u_keyx/ntt_load_ready, min at u_falcon.u_fctx/u_keyx/ntt_load_ready
    set_input_delay -max 482 -clock clk [get_ports ntt_load_ready]
    set_input_delay -min 85 -clock clk [get_ports ntt_load_ready]
    # ntt_load_valid: max at u_falcon.u_fctx/u_keyx/ntt_load_valid, min at u_falcon.u_fctx/u_keyx/ntt_load_valid
    set_output_delay -max 536 -clock clk [get_ports ntt_load_valid]
    set_output_delay -min 52 -clock clk [get_ports ntt_load_valid]
    # scalars: max at u_falcon.u_fctx/u_keyx/scalars[575], min at u_falcon.u_fctx/u_keyx/scalars[0]
    set_input_delay -max 144 -clock clk [get_ports scalars]
    set_input_delay -min 39 -clock clk [get_ports scalars]
    # job_abort: max at u_falcon.u_fctx/u_keyx/job_abort, min at u_falcon.u_fctx/u_keyx/job_abort
    set_input_delay -max 321 -clock clk [get_ports job_abort]
    set_input_delay -min 67 -clock clk [get_ports job_abort]
    # busy: max at u_falcon.u_fctx/u_keyx/busy, min at u_falcon.u_fctx/u_keyx/busy
    set_output_delay -max 1865 -clock clk [get_ports busy]
    set_output_delay -min 89 -clock clk [get_ports busy]
    # region_req: max at u_falcon.u_fctx/u_keyx/region_req[267], min at u_falcon.u_fctx/u_keyx/region_req[256], 2 of 270 bits untimed
    set_output_delay -max 311 -clock clk [get_ports region_req]
    set_output_delay -min 50 -clock clk [get_ports region_req]
    # region_valid: max at u_falcon.u_fctx/u_keyx/region_valid, min at u_falcon.u_fctx/u_keyx/region_valid
    set_output_delay -max 534 -clock clk [get_ports region_valid]
    set_output_delay -min 69 -clock clk [get_ports region_valid]
    # ntt_done: max at u_falcon.u_fctx/u_keyx/ntt_done[32], min at u_falcon.u_fctx/u_keyx/ntt_done[0]
    set_input_delay -max 108 -clock clk [get_ports ntt_done]
    set_input_delay -min 43 -clock clk [get_ports ntt_done]
    # ntt_done_valid: max at u_falcon.u_fctx/u_keyx/ntt_done_valid, min at u_falcon.u_fctx/u_keyx/ntt_done_valid
    set_input_delay -max 484 -clock clk [get_ports ntt_done_valid]
    set_input_delay -min 61 -clock clk [get_ports ntt_done_valid]
    # ntt_cmd: max at u_falcon.u_fctx/u_keyx/ntt_cmd[47], min at u_falcon.u_fctx/u_keyx/ntt_cmd[11], 3 of 48 bits untimed
    set_output_delay -max 438 -clock clk [get_ports ntt_cmd]
    set_output_delay -min 39 -clock clk [get_ports ntt_cmd]
    # ntt_cmd_ready: max at u_falcon.u_fctx/u_keyx/ntt_cmd_ready, min at u_falcon.u_fctx/u_keyx/ntt_cmd_ready
    set_input_delay -max 653 -clock clk [get_ports ntt_cmd_ready]
    set_input_delay -min 70 -clock clk [get_ports ntt_cmd_ready]
    # ntt_cmd_valid: max at u_falcon.u_fctx/u_keyx/ntt_cmd_valid, min at u_falcon.u_fctx/u_keyx/ntt_cmd_valid
    set_output_delay -max 386 -clock clk [get_ports ntt_cmd_valid]
    set_output_delay -min 64 -clock clk [get_ports ntt_cmd_valid]
    # spg_state_pos: max at u_falcon.u_fctx/u_keyx/spg_state_pos[7], min at u_falcon.u_fctx/u_keyx/spg_state_pos[0]
    set_input_delay -max 645 -clock clk [get_ports spg_state_pos]
    set_input_delay -min 78 -clock clk [get_ports spg_state_pos]
    # spg_state_valid: max at u_falcon.u_fctx/u_keyx/spg_state_valid, min at u_falcon.u_fctx/u_keyx/spg_state_valid
    set_input_delay -max 484 -clock clk [get_ports spg_state_valid]
    set_input_delay -min 63 -clock clk [get_ports spg_state_valid]
    # spg_absorb: max at u_falcon.u_fctx/u_keyx/spg_absorb[4], min at u_falcon.u_fctx/u_keyx/spg_absorb[0]
    set_output_delay -max 651 -clock clk [get_ports spg_absorb]
    set_output_delay -min 48 -clock clk [get_ports spg_absorb]
    # spg_absorb_ready: max at u_falcon.u_fctx/u_keyx/spg_absorb_ready, min at u_falcon.u_fctx/u_keyx/spg_absorb_ready
    set_input_delay -max 274 -clock clk [get_ports spg_absorb_ready]
    set_input_delay -min 81 -clock clk [get_ports spg_absorb_ready]
    # spg_absorb_valid: max at u_falcon.u_fctx/u_keyx/spg_absorb_valid, min at u_falcon.u_fctx/u_keyx/spg_absorb_valid
    set_output_delay -max 735 -clock clk [get_ports spg_absorb_valid]
    set_output_delay -min 136 -clock clk [get_ports spg_absorb_valid]
    # spg_cmd_done: max at u_falcon.u_fctx/u_keyx/spg_cmd_done, min at u_falcon.u_fctx/u_keyx/spg_cmd_done
    set_input_delay -max 480 -clock clk [get_ports spg_cmd_done]
    set_input_delay -min 54 -clock clk [get_ports spg_cmd_done]
    # spg_cmd: max at u_falcon.u_fctx/u_keyx/spg_cmd[63], min at u_falcon.u_fctx/u_keyx/spg_cmd[41], 48 of 65 bits untimed
    set_output_delay -max 550 -clock clk [get_ports spg_cmd]
    set_output_delay -min 31 -clock clk [get_ports spg_cmd]
    # spg_cmd_ready: max at u_falcon.u_fctx/u_keyx/spg_cmd_ready, min at u_falcon.u_fctx/u_keyx/spg_cmd_ready
    set_input_delay -max 138 -clock clk [get_ports spg_cmd_ready]
    set_input_delay -min 55 -clock clk [get_ports spg_cmd_ready]
    # spg_cmd_valid: max at u_falcon.u_fctx/u_keyx/spg_cmd_valid, min at u_falcon.u_fctx/u_keyx/spg_cmd_valid
    set_output_delay -max 524 -clock clk [get_ports spg_cmd_valid]
    set_output_delay -min 62 -clock clk [get_ports spg_cmd_valid]
    # spg_flush: max at u_falcon.u_fctx/u_keyx/spg_flush, min at u_falcon.u_fctx/u_keyx/spg_flush
    set_output_delay -max 445 -clock clk [get_ports spg_flush]
    set_output_delay -min 41 -clock clk [get_ports spg_flush]
    # done: max at u_falcon.u_fctx/u_keyx/done[16], min at u_falcon.u_fctx/u_keyx/done[17], 17 of 20 bits untimed
    set_output_delay -max 313 -clock clk [get_ports done]
    set_output_delay -min 31 -clock clk [get_ports done]
    # done_valid: max at u_falcon.u_fctx/u_keyx/done_valid, min at u_falcon.u_fctx/u_keyx/done_valid
    set_output_delay -max 375 -clock clk [get_ports done_valid]
    set_output_delay -min 55 -clock clk [get_ports done_valid]
    # job: max at u_falcon.u_fctx/u_keyx/job[3], min at u_falcon.u_fctx/u_keyx/job[57]
    set_input_delay -max 151 -clock clk [get_ports job]
    set_input_delay -min 40 -clock clk [get_ports job]
  }
} else {
  error "constraint.sdc has no port delays for $design"
}
