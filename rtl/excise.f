+incdir+rtl/include
rtl/excise/bw_excise.v
