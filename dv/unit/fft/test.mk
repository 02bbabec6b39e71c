# FFT and IFFT against NumPy within the error bounds of the specification
UNIT_TESTS += fft_numpy
fft_numpy_TOP  := nks_fft_tb_top
fft_numpy_F    := rtl/common/common.f rtl/fft/fft.f dv/unit/fft/tb.f
fft_numpy_CPP  := dv/unit/fft/fft_tb.cpp
fft_numpy_RUNS := "+seed=1" "+seed=2 +groups=10" "+seed=3 +reset=1" \
                  "+seed=4 +reset=1 +verilator+rand+reset+2 +verilator+seed+4"

# The same traffic, every block also compared bit for bit with the reference model
UNIT_TESTS += fft_model
fft_model_TOP   := nks_fft_tb_top
fft_model_F     := rtl/common/common.f rtl/fft/fft.f dv/unit/fft/tb.f
fft_model_CPP   := dv/unit/fft/fft_tb.cpp
fft_model_MODEL := yes
fft_model_FLAGS := -CFLAGS -DNKS_FFT_MODEL
fft_model_RUNS  := "+seed=11 +groups=10 +negdc=1" "+seed=12 +reset=1 +groups=10" \
                   "+seed=13 +reset=1 +groups=8 +verilator+rand+reset+2 +verilator+seed+13"
