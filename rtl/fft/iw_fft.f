${IW_ROOT}/rtl/fft/iw_fft.sv
