+incdir+rtl/include
rtl/fft/bw_fft.v
