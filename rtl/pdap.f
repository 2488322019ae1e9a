+incdir+rtl/include
rtl/pdap/bw_pdap.v
