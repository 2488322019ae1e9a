+incdir+rtl/include
rtl/zc/bw_zc.v
