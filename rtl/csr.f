+incdir+rtl/include
rtl/csr/bw_csr_axil.v
rtl/csr/bw_csr.v
