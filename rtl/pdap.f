+incdir+rtl/include
rtl/pdap/bw_pdap_bank.v
rtl/pdap/bw_pdap.v
