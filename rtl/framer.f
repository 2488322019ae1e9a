+incdir+rtl/include
rtl/framer/bw_framer.v
rtl/framer/bw_framer_sets.v
