-f rtl/kgen_flow.f
-f rtl/fctx.f
-f rtl/hostq.f
-f rtl/dma.f
-f rtl/const.f
-f rtl/keccak.f
-f rtl/ntt.f
-f rtl/seq.f
rtl/top/rf_falcon.sv
rtl/top/rf_falcon_build.sv
