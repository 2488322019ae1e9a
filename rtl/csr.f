+incdir+rtl/include
rtl/csr/bw_csr.v
