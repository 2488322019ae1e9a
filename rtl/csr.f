+incdir+rtl/include
rtl/csr/bw_csr_axil.v
rtl/csr/bw_csr_regs.v
rtl/csr/bw_csr_events.v
rtl/csr/bw_csr_read.v
rtl/csr/bw_csr.v
