+incdir+rtl/include
rtl/framer/bw_framer.v
