${IW_ROOT}/rtl/fft/iw_fft_twiddle_pkg.sv
${IW_ROOT}/rtl/fft/iw_fft_sched.sv
${IW_ROOT}/rtl/fft/iw_fft_symbuf.sv
${IW_ROOT}/rtl/fft/iw_fft_delay.sv
${IW_ROOT}/rtl/fft/iw_fft_bf.sv
${IW_ROOT}/rtl/fft/iw_fft_twiddle.sv
${IW_ROOT}/rtl/fft/iw_fft_pipe.sv
${IW_ROOT}/rtl/fft/iw_fft_reorder.sv
${IW_ROOT}/rtl/fft/iw_fft.sv
