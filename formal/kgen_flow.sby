# The real rf_kgen controller with its seed, feed and h units, in a build of MAX_LOGN 3 running
# jobs of logn 2 with KEYGEN_LIMIT 1 or 2. The sampler, the checks, the solver and the image unit
# are cut, and the harness assumes their answers within stated bounds, as it does for the DMA,
# the TRNG, sponge 0, rf_ntt, the key region and rf_keyx (each handshake within 2 waiting cycles,
# rf_keyx done within 16 cycles of an abort).
# bmc: smtbmc bitwuzla, bounded at 48 cycles from reset. An abort ends the job ABORTED within
# 32 cycles with no DMA command from the abort on. 48 cycles hold the seed intake and the start
# of the first candidate only, because the SAMPLE phase lasts 3,600 cycles, so the depth is not
# enough for the later phases.
# prove: smtbmc bitwuzla, k-induction at 28. Undecided, the induction fails on an unreachable
# state of the write path (doc/known_issues.rst).
# cover: smtbmc bitwuzla to 48 cycles, an abort in the seed read and in the SAMPLE phase, and a
# job ended ABORTED.

[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 48
prove: mode prove
prove: depth 28
cover: mode cover
cover: depth 48
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -f rtl/kgen_flow.f formal/kgen_flow/rf_formal_kgen_flow.sv --top rf_formal_kgen_flow
hierarchy -top rf_formal_kgen_flow
proc
# the sampler, the checks, the solver and the image unit answer within the bounds the harness assumes
cutpoint w:u_kgen.u_sample.wipe_done w:u_kgen.u_sample.busy w:u_kgen.u_sample.start_ready w:u_kgen.u_sample.stream_ready w:u_kgen.u_sample.done_valid w:u_kgen.u_sample.done w:u_kgen.u_sample.read_ready w:u_kgen.u_sample.read_rvalid w:u_kgen.u_sample.read_rsp
cutpoint w:u_kgen.u_check.wipe_done w:u_kgen.u_check.busy w:u_kgen.u_check.start_ready w:u_kgen.u_check.done_valid w:u_kgen.u_check.done w:u_kgen.u_check.read_valid w:u_kgen.u_check.read_req w:u_kgen.u_check.pass_valid w:u_kgen.u_check.pass_cmd w:u_kgen.u_check.coef_valid w:u_kgen.u_check.coef w:u_kgen.u_check.ntt_cmd_valid w:u_kgen.u_check.ntt_cmd w:u_kgen.u_check.ntt_load_valid w:u_kgen.u_check.ntt_load w:u_kgen.u_check.ntt_store_ready
cutpoint w:u_kgen.u_ntru.wipe_done w:u_kgen.u_ntru.busy w:u_kgen.u_ntru.solve_ready w:u_kgen.u_ntru.small_in_ready w:u_kgen.u_ntru.solve_done_valid w:u_kgen.u_ntru.solve_done w:u_kgen.u_ntru.read_ready w:u_kgen.u_ntru.small_out_valid w:u_kgen.u_ntru.small_out w:u_kgen.u_ntru.prime_req_valid w:u_kgen.u_ntru.prime_req w:u_kgen.u_ntru.sched_req_valid w:u_kgen.u_ntru.sched_req w:u_kgen.u_ntru.pass_valid w:u_kgen.u_ntru.pass_cmd w:u_kgen.u_ntru.f64_valid w:u_kgen.u_ntru.f64 w:u_kgen.u_ntru.k_ready w:u_kgen.u_ntru.trace_valid w:u_kgen.u_ntru.trace
cutpoint w:u_kgen.u_image.wipe_done w:u_kgen.u_image.busy w:u_kgen.u_image.start_ready w:u_kgen.u_image.read_valid w:u_kgen.u_image.read_req w:u_kgen.u_image.solve_read_valid w:u_kgen.u_image.small_out_ready w:u_kgen.u_image.image_valid w:u_kgen.u_image.image
prep -top rf_formal_kgen_flow
memory_map
opt -fast

[files]
rtl/common.f rtl/common.f
rtl/kgen.f rtl/kgen.f
rtl/kgen_flow.f rtl/kgen_flow.f
rtl/ntru.f rtl/ntru.f
rtl/ntru_core.f rtl/ntru_core.f
rtl/ntru_gcd.f rtl/ntru_gcd.f
rtl/common rtl/common
rtl/kgen rtl/kgen
rtl/ntru rtl/ntru
formal/kgen_flow/rf_formal_kgen_flow.sv formal/kgen_flow/rf_formal_kgen_flow.sv
