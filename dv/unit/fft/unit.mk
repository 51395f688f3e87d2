FFT_VECTORS := $(BUILD)/fft_vectors

LINT_BUILDS += rtl/fft.f:rf_fft dv/unit/fft/fft_p1.f:rf_fft_p1
ELAB_TOPS += rtl/fft.f:rf_fft dv/unit/fft/fft_p1.f:rf_fft_p1
TEST_TARGETS += test-fft

FFT_TB := $(ROOT)/dv/unit/fft/tb_fft.sv

.PHONY: test-fft test-fft-p1 test-fft-p2 fft-vectors

fft-vectors:
	mkdir -p $(FFT_VECTORS)
	$(PYTHON) $(ROOT)/dv/unit/fft/gen_vectors.py --out $(FFT_VECTORS) --seed 4041

test-fft: test-fft-p1 test-fft-p2

test-fft-p1 test-fft-p2: test-fft-p%: fft-vectors
	mkdir -p $(BUILD)/fft_p$*
	cp $(FFT_VECTORS)/twiddles.hex $(BUILD)/fft_p$*/
	$(call rf_verilate,fft_p$*,-f $(ROOT)/rtl/fft.f $(FFT_TB),tb_fft,-GPIPES=$*,+vectors=$(FFT_VECTORS)/fft_script.txt)
