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
} elseif { $design in {rf_fp_mul rf_ntt rf_keyx rf_ntru rf_ntru_core rf_ntru_gcd rf_ntru_babai rf_ntru_ctrl rf_kgen_sample rf_kgen_check rf_kgen_image} } {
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
  # rf_ntt is kept as a module in that synthesis for this purpose (SYNTH_KEEP_MODULES in config.mk).
  if { $design eq "rf_fp_mul" } {
    # clear: max at u_falcon.u_fctx/u_sampz/g_lane[0].u_lane/u_fmul.u_mul/clear, min at u_falcon.u_fctx/u_sampz/g_lane[0].u_lane/u_fmul.u_mul/clear
    set_input_delay -max 835 -clock clk [get_ports clear]
    set_input_delay -min 127 -clock clk [get_ports clear]
    # y: max at u_falcon.u_fctx/u_sampz/g_lane[1].u_lane/u_fmul.u_mul/y[54], min at u_falcon.u_fctx/u_sampz/g_lane[0].u_lane/u_fmul.u_mul/y[62]
    set_output_delay -max 1945 -clock clk [get_ports y]
    set_output_delay -min 29 -clock clk [get_ports y]
    # b: max at u_falcon.u_fctx/u_sampz/g_lane[0].u_lane/u_fmul.u_mul/b[54], min at u_falcon.u_fctx/u_sampz/g_lane[1].u_lane/u_fmul.u_mul/b[3]
    set_input_delay -max 624 -clock clk [get_ports b]
    set_input_delay -min 64 -clock clk [get_ports b]
    # a: max at u_falcon.u_fctx/u_sampz/g_lane[1].u_lane/u_fmul.u_mul/a[54], min at u_falcon.u_fctx/u_fpu/g_pipe[0].u_pipe/g_mul[2].u_mul/a[61]
    set_input_delay -max 922 -clock clk [get_ports a]
    set_input_delay -min 58 -clock clk [get_ports a]
  } elseif { $design eq "rf_ntt" } {
    # tw_inverse: max at u_falcon.u_ntt/tw_inverse[0], min at u_falcon.u_ntt/tw_inverse[1]
    set_output_delay -max 40 -clock clk [get_ports tw_inverse]
    set_output_delay -min -9 -clock clk [get_ports tw_inverse]
    # coef_out: max at u_falcon.u_ntt/coef_out[14], min at u_falcon.u_ntt/coef_out[15], 16 of 32 bits untimed
    set_output_delay -max 196 -clock clk [get_ports coef_out]
    set_output_delay -min 18 -clock clk [get_ports coef_out]
    # coef_out_ready: max at u_falcon.u_ntt/coef_out_ready[0], min at u_falcon.u_ntt/coef_out_ready[0], 1 of 2 bits untimed
    set_input_delay -max 340 -clock clk [get_ports coef_out_ready]
    set_input_delay -min 111 -clock clk [get_ports coef_out_ready]
    # coef_out_valid: max at u_falcon.u_ntt/coef_out_valid[0], min at u_falcon.u_ntt/coef_out_valid[0], 1 of 2 bits untimed
    set_output_delay -max 436 -clock clk [get_ports coef_out_valid]
    set_output_delay -min 29 -clock clk [get_ports coef_out_valid]
    # coef_in: max at u_falcon.u_ntt/coef_in[11], min at u_falcon.u_ntt/coef_in[31]
    set_input_delay -max 854 -clock clk [get_ports coef_in]
    set_input_delay -min 78 -clock clk [get_ports coef_in]
    # coef_in_ready: max at u_falcon.u_ntt/coef_in_ready[0], min at u_falcon.u_ntt/coef_in_ready[1]
    set_output_delay -max 766 -clock clk [get_ports coef_in_ready]
    set_output_delay -min 26 -clock clk [get_ports coef_in_ready]
    # coef_in_valid: max at u_falcon.u_ntt/coef_in_valid[0], min at u_falcon.u_ntt/coef_in_valid[1]
    set_input_delay -max 788 -clock clk [get_ports coef_in_valid]
    set_input_delay -min 64 -clock clk [get_ports coef_in_valid]
    # cmd: max at u_falcon.u_ntt/cmd[39], min at u_falcon.u_ntt/cmd[86], 34 of 96 bits untimed
    set_input_delay -max 793 -clock clk [get_ports cmd]
    set_input_delay -min 51 -clock clk [get_ports cmd]
    # cmd_ready: max at u_falcon.u_ntt/cmd_ready[0], min at u_falcon.u_ntt/cmd_ready[0]
    set_output_delay -max 200 -clock clk [get_ports cmd_ready]
    set_output_delay -min 20 -clock clk [get_ports cmd_ready]
    # cmd_valid: max at u_falcon.u_ntt/cmd_valid[0], min at u_falcon.u_ntt/cmd_valid[1]
    set_input_delay -max 539 -clock clk [get_ports cmd_valid]
    set_input_delay -min 54 -clock clk [get_ports cmd_valid]
    # flush: max at u_falcon.u_ntt/flush[0], min at u_falcon.u_ntt/flush[1]
    set_input_delay -max 476 -clock clk [get_ports flush]
    set_input_delay -min 70 -clock clk [get_ports flush]
    # tw_data: max at u_falcon.u_ntt/tw_data[0], min at u_falcon.u_ntt/tw_data[15]
    set_input_delay -max 101 -clock clk [get_ports tw_data]
    set_input_delay -min 44 -clock clk [get_ports tw_data]
    # tw_index: max at u_falcon.u_ntt/tw_index[0], min at u_falcon.u_ntt/tw_index[8]
    set_output_delay -max 201 -clock clk [get_ports tw_index]
    set_output_delay -min -11 -clock clk [get_ports tw_index]
    # tw_req_valid: max at u_falcon.u_ntt/tw_req_valid[0], min at u_falcon.u_ntt/tw_req_valid[1]
    set_output_delay -max 556 -clock clk [get_ports tw_req_valid]
    set_output_delay -min -9 -clock clk [get_ports tw_req_valid]
    # scalars: max at u_falcon.u_ntt/scalars[1160], min at u_falcon.u_ntt/scalars[632]
    set_input_delay -max 197 -clock clk [get_ports scalars]
    set_input_delay -min 38 -clock clk [get_ports scalars]
    # done: max at u_falcon.u_ntt/done[32], min at u_falcon.u_ntt/done[32], 64 of 66 bits untimed
    set_output_delay -max 394 -clock clk [get_ports done]
    set_output_delay -min 34 -clock clk [get_ports done]
    # done_valid: max at u_falcon.u_ntt/done_valid[1], min at u_falcon.u_ntt/done_valid[0]
    set_output_delay -max 305 -clock clk [get_ports done_valid]
    set_output_delay -min 15 -clock clk [get_ports done_valid]
    # rst_n: no timed path in 1 bits
  } elseif { $design eq "rf_keyx" } {
    # leaf_rsp: max at u_falcon.u_fctx/u_keyx/leaf_rsp[126], min at u_falcon.u_fctx/u_keyx/leaf_rsp[11]
    set_input_delay -max 109 -clock clk [get_ports leaf_rsp]
    set_input_delay -min 46 -clock clk [get_ports leaf_rsp]
    # leaf_rsp_valid: max at u_falcon.u_fctx/u_keyx/leaf_rsp_valid, min at u_falcon.u_fctx/u_keyx/leaf_rsp_valid
    set_input_delay -max 524 -clock clk [get_ports leaf_rsp_valid]
    set_input_delay -min 56 -clock clk [get_ports leaf_rsp_valid]
    # pass_done_tag: max at u_falcon.u_fctx/u_keyx/pass_done_tag[0], min at u_falcon.u_fctx/u_keyx/pass_done_tag[0]
    set_input_delay -max 208 -clock clk [get_ports pass_done_tag]
    set_input_delay -min 52 -clock clk [get_ports pass_done_tag]
    # spg_state: max at u_falcon.u_fctx/u_keyx/spg_state[136], min at u_falcon.u_fctx/u_keyx/spg_state[1089]
    set_input_delay -max 138 -clock clk [get_ports spg_state]
    set_input_delay -min 43 -clock clk [get_ports spg_state]
    # kill: max at u_falcon.u_fctx/u_keyx/kill, min at u_falcon.u_fctx/u_keyx/kill
    set_input_delay -max 667 -clock clk [get_ports kill]
    set_input_delay -min 97 -clock clk [get_ports kill]
    # start: max at u_falcon.u_fctx/u_keyx/start, min at u_falcon.u_fctx/u_keyx/start
    set_input_delay -max 93 -clock clk [get_ports start]
    set_input_delay -min 40 -clock clk [get_ports start]
    # pass_cmd: max at u_falcon.u_fctx/u_keyx/pass_cmd[158], min at u_falcon.u_fctx/u_keyx/pass_cmd[166], 20 of 167 bits untimed
    set_output_delay -max 767 -clock clk [get_ports pass_cmd]
    set_output_delay -min 55 -clock clk [get_ports pass_cmd]
    # leaf_req: max at u_falcon.u_fctx/u_keyx/leaf_req[131], min at u_falcon.u_fctx/u_keyx/leaf_req[11], 2 of 144 bits untimed
    set_output_delay -max 1488 -clock clk [get_ports leaf_req]
    set_output_delay -min 26 -clock clk [get_ports leaf_req]
    # leaf_ready: max at u_falcon.u_fctx/u_keyx/leaf_ready, min at u_falcon.u_fctx/u_keyx/leaf_ready
    set_input_delay -max 1810 -clock clk [get_ports leaf_ready]
    set_input_delay -min 124 -clock clk [get_ports leaf_ready]
    # leaf_valid: max at u_falcon.u_fctx/u_keyx/leaf_valid, min at u_falcon.u_fctx/u_keyx/leaf_valid
    set_output_delay -max 897 -clock clk [get_ports leaf_valid]
    set_output_delay -min 62 -clock clk [get_ports leaf_valid]
    # pass_valid: max at u_falcon.u_fctx/u_keyx/pass_valid, min at u_falcon.u_fctx/u_keyx/pass_valid
    set_output_delay -max 785 -clock clk [get_ports pass_valid]
    set_output_delay -min 32 -clock clk [get_ports pass_valid]
    # pass_done: max at u_falcon.u_fctx/u_keyx/pass_done, min at u_falcon.u_fctx/u_keyx/pass_done
    set_input_delay -max 336 -clock clk [get_ports pass_done]
    set_input_delay -min 79 -clock clk [get_ports pass_done]
    # pass_ready: max at u_falcon.u_fctx/u_keyx/pass_ready, min at u_falcon.u_fctx/u_keyx/pass_ready
    set_input_delay -max 762 -clock clk [get_ports pass_ready]
    set_input_delay -min 108 -clock clk [get_ports pass_ready]
    # dma_idle: max at u_falcon.u_fctx/u_keyx/dma_idle, min at u_falcon.u_fctx/u_keyx/dma_idle
    set_input_delay -max 396 -clock clk [get_ports dma_idle]
    set_input_delay -min 58 -clock clk [get_ports dma_idle]
    # dma_beat: max at u_falcon.u_fctx/u_keyx/dma_beat[1], min at u_falcon.u_fctx/u_keyx/dma_beat[0]
    set_input_delay -max 107 -clock clk [get_ports dma_beat]
    set_input_delay -min 45 -clock clk [get_ports dma_beat]
    # dma_beat_ready: max at u_falcon.u_fctx/u_keyx/dma_beat_ready, min at u_falcon.u_fctx/u_keyx/dma_beat_ready
    set_output_delay -max 357 -clock clk [get_ports dma_beat_ready]
    set_output_delay -min 100 -clock clk [get_ports dma_beat_ready]
    # dma_beat_valid: max at u_falcon.u_fctx/u_keyx/dma_beat_valid, min at u_falcon.u_fctx/u_keyx/dma_beat_valid
    set_input_delay -max 518 -clock clk [get_ports dma_beat_valid]
    set_input_delay -min 65 -clock clk [get_ports dma_beat_valid]
    # dma_cmd: max at u_falcon.u_fctx/u_keyx/dma_cmd[32], min at u_falcon.u_fctx/u_keyx/dma_cmd[90], 19 of 96 bits untimed
    set_output_delay -max 762 -clock clk [get_ports dma_cmd]
    set_output_delay -min 31 -clock clk [get_ports dma_cmd]
    # dma_cmd_ready: max at u_falcon.u_fctx/u_keyx/dma_cmd_ready, min at u_falcon.u_fctx/u_keyx/dma_cmd_ready
    set_input_delay -max 495 -clock clk [get_ports dma_cmd_ready]
    set_input_delay -min 74 -clock clk [get_ports dma_cmd_ready]
    # dma_cmd_valid: max at u_falcon.u_fctx/u_keyx/dma_cmd_valid, min at u_falcon.u_fctx/u_keyx/dma_cmd_valid
    set_output_delay -max 539 -clock clk [get_ports dma_cmd_valid]
    set_output_delay -min 77 -clock clk [get_ports dma_cmd_valid]
    # coef: max at u_falcon.u_fctx/u_keyx/coef[32], min at u_falcon.u_fctx/u_keyx/coef[5], 1 of 33 bits untimed
    set_output_delay -max 1092 -clock clk [get_ports coef]
    set_output_delay -min 71 -clock clk [get_ports coef]
    # coef_ready: max at u_falcon.u_fctx/u_keyx/coef_ready, min at u_falcon.u_fctx/u_keyx/coef_ready
    set_input_delay -max 521 -clock clk [get_ports coef_ready]
    set_input_delay -min 87 -clock clk [get_ports coef_ready]
    # coef_valid: max at u_falcon.u_fctx/u_keyx/coef_valid, min at u_falcon.u_fctx/u_keyx/coef_valid
    set_output_delay -max 633 -clock clk [get_ports coef_valid]
    set_output_delay -min 87 -clock clk [get_ports coef_valid]
    # ntt_store: max at u_falcon.u_fctx/u_keyx/ntt_store[5], min at u_falcon.u_fctx/u_keyx/ntt_store[0]
    set_input_delay -max 302 -clock clk [get_ports ntt_store]
    set_input_delay -min 60 -clock clk [get_ports ntt_store]
    # ntt_store_ready: max at u_falcon.u_fctx/u_keyx/ntt_store_ready, min at u_falcon.u_fctx/u_keyx/ntt_store_ready
    set_output_delay -max 498 -clock clk [get_ports ntt_store_ready]
    set_output_delay -min 21 -clock clk [get_ports ntt_store_ready]
    # ntt_store_valid: max at u_falcon.u_fctx/u_keyx/ntt_store_valid, min at u_falcon.u_fctx/u_keyx/ntt_store_valid
    set_input_delay -max 527 -clock clk [get_ports ntt_store_valid]
    set_input_delay -min 87 -clock clk [get_ports ntt_store_valid]
    # ntt_load: max at u_falcon.u_fctx/u_keyx/ntt_load[0], min at u_falcon.u_fctx/u_keyx/ntt_load[1]
    set_output_delay -max 1688 -clock clk [get_ports ntt_load]
    set_output_delay -min 69 -clock clk [get_ports ntt_load]
    # ntt_load_ready: max at u_falcon.u_fctx/u_keyx/ntt_load_ready, min at u_falcon.u_fctx/u_keyx/ntt_load_ready
    set_input_delay -max 552 -clock clk [get_ports ntt_load_ready]
    set_input_delay -min 129 -clock clk [get_ports ntt_load_ready]
    # ntt_load_valid: max at u_falcon.u_fctx/u_keyx/ntt_load_valid, min at u_falcon.u_fctx/u_keyx/ntt_load_valid
    set_output_delay -max 585 -clock clk [get_ports ntt_load_valid]
    set_output_delay -min 58 -clock clk [get_ports ntt_load_valid]
    # scalars: max at u_falcon.u_fctx/u_keyx/scalars[574], min at u_falcon.u_fctx/u_keyx/scalars[0]
    set_input_delay -max 134 -clock clk [get_ports scalars]
    set_input_delay -min 39 -clock clk [get_ports scalars]
    # job_abort: max at u_falcon.u_fctx/u_keyx/job_abort, min at u_falcon.u_fctx/u_keyx/job_abort
    set_input_delay -max 324 -clock clk [get_ports job_abort]
    set_input_delay -min 66 -clock clk [get_ports job_abort]
    # busy: max at u_falcon.u_fctx/u_keyx/busy, min at u_falcon.u_fctx/u_keyx/busy
    set_output_delay -max 2126 -clock clk [get_ports busy]
    set_output_delay -min 86 -clock clk [get_ports busy]
    # region_req: max at u_falcon.u_fctx/u_keyx/region_req[267], min at u_falcon.u_fctx/u_keyx/region_req[266], 2 of 270 bits untimed
    set_output_delay -max 310 -clock clk [get_ports region_req]
    set_output_delay -min 50 -clock clk [get_ports region_req]
    # region_valid: max at u_falcon.u_fctx/u_keyx/region_valid, min at u_falcon.u_fctx/u_keyx/region_valid
    set_output_delay -max 542 -clock clk [get_ports region_valid]
    set_output_delay -min 72 -clock clk [get_ports region_valid]
    # ntt_done: max at u_falcon.u_fctx/u_keyx/ntt_done[32], min at u_falcon.u_fctx/u_keyx/ntt_done[0]
    set_input_delay -max 110 -clock clk [get_ports ntt_done]
    set_input_delay -min 40 -clock clk [get_ports ntt_done]
    # ntt_done_valid: max at u_falcon.u_fctx/u_keyx/ntt_done_valid, min at u_falcon.u_fctx/u_keyx/ntt_done_valid
    set_input_delay -max 526 -clock clk [get_ports ntt_done_valid]
    set_input_delay -min 62 -clock clk [get_ports ntt_done_valid]
    # ntt_cmd: max at u_falcon.u_fctx/u_keyx/ntt_cmd[47], min at u_falcon.u_fctx/u_keyx/ntt_cmd[11], 3 of 48 bits untimed
    set_output_delay -max 441 -clock clk [get_ports ntt_cmd]
    set_output_delay -min 40 -clock clk [get_ports ntt_cmd]
    # ntt_cmd_ready: max at u_falcon.u_fctx/u_keyx/ntt_cmd_ready, min at u_falcon.u_fctx/u_keyx/ntt_cmd_ready
    set_input_delay -max 668 -clock clk [get_ports ntt_cmd_ready]
    set_input_delay -min 70 -clock clk [get_ports ntt_cmd_ready]
    # ntt_cmd_valid: max at u_falcon.u_fctx/u_keyx/ntt_cmd_valid, min at u_falcon.u_fctx/u_keyx/ntt_cmd_valid
    set_output_delay -max 366 -clock clk [get_ports ntt_cmd_valid]
    set_output_delay -min 46 -clock clk [get_ports ntt_cmd_valid]
    # spg_state_pos: max at u_falcon.u_fctx/u_keyx/spg_state_pos[7], min at u_falcon.u_fctx/u_keyx/spg_state_pos[5]
    set_input_delay -max 624 -clock clk [get_ports spg_state_pos]
    set_input_delay -min 98 -clock clk [get_ports spg_state_pos]
    # spg_state_valid: max at u_falcon.u_fctx/u_keyx/spg_state_valid, min at u_falcon.u_fctx/u_keyx/spg_state_valid
    set_input_delay -max 523 -clock clk [get_ports spg_state_valid]
    set_input_delay -min 57 -clock clk [get_ports spg_state_valid]
    # spg_absorb: max at u_falcon.u_fctx/u_keyx/spg_absorb[4], min at u_falcon.u_fctx/u_keyx/spg_absorb[0]
    set_output_delay -max 725 -clock clk [get_ports spg_absorb]
    set_output_delay -min 34 -clock clk [get_ports spg_absorb]
    # spg_absorb_ready: max at u_falcon.u_fctx/u_keyx/spg_absorb_ready, min at u_falcon.u_fctx/u_keyx/spg_absorb_ready
    set_input_delay -max 366 -clock clk [get_ports spg_absorb_ready]
    set_input_delay -min 66 -clock clk [get_ports spg_absorb_ready]
    # spg_absorb_valid: max at u_falcon.u_fctx/u_keyx/spg_absorb_valid, min at u_falcon.u_fctx/u_keyx/spg_absorb_valid
    set_output_delay -max 732 -clock clk [get_ports spg_absorb_valid]
    set_output_delay -min 107 -clock clk [get_ports spg_absorb_valid]
    # spg_cmd_done: max at u_falcon.u_fctx/u_keyx/spg_cmd_done, min at u_falcon.u_fctx/u_keyx/spg_cmd_done
    set_input_delay -max 518 -clock clk [get_ports spg_cmd_done]
    set_input_delay -min 54 -clock clk [get_ports spg_cmd_done]
    # spg_cmd: max at u_falcon.u_fctx/u_keyx/spg_cmd[62], min at u_falcon.u_fctx/u_keyx/spg_cmd[36], 48 of 65 bits untimed
    set_output_delay -max 511 -clock clk [get_ports spg_cmd]
    set_output_delay -min 34 -clock clk [get_ports spg_cmd]
    # spg_cmd_ready: max at u_falcon.u_fctx/u_keyx/spg_cmd_ready, min at u_falcon.u_fctx/u_keyx/spg_cmd_ready
    set_input_delay -max 118 -clock clk [get_ports spg_cmd_ready]
    set_input_delay -min 48 -clock clk [get_ports spg_cmd_ready]
    # spg_cmd_valid: max at u_falcon.u_fctx/u_keyx/spg_cmd_valid, min at u_falcon.u_fctx/u_keyx/spg_cmd_valid
    set_output_delay -max 485 -clock clk [get_ports spg_cmd_valid]
    set_output_delay -min 56 -clock clk [get_ports spg_cmd_valid]
    # spg_flush: max at u_falcon.u_fctx/u_keyx/spg_flush, min at u_falcon.u_fctx/u_keyx/spg_flush
    set_output_delay -max 413 -clock clk [get_ports spg_flush]
    set_output_delay -min 36 -clock clk [get_ports spg_flush]
    # done: max at u_falcon.u_fctx/u_keyx/done[17], min at u_falcon.u_fctx/u_keyx/done[16], 17 of 20 bits untimed
    set_output_delay -max 300 -clock clk [get_ports done]
    set_output_delay -min 32 -clock clk [get_ports done]
    # done_valid: max at u_falcon.u_fctx/u_keyx/done_valid, min at u_falcon.u_fctx/u_keyx/done_valid
    set_output_delay -max 312 -clock clk [get_ports done_valid]
    set_output_delay -min 36 -clock clk [get_ports done_valid]
    # job: max at u_falcon.u_fctx/u_keyx/job[2], min at u_falcon.u_fctx/u_keyx/job[46]
    set_input_delay -max 151 -clock clk [get_ports job]
    set_input_delay -min 40 -clock clk [get_ports job]
    # rst_n: no timed path in 1 bits
  }
} else {
  error "constraint.sdc has no port delays for $design"
}
