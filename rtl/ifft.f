+incdir+rtl/include
rtl/ifft/bw_ifft.v
