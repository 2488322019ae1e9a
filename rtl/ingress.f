+incdir+rtl/include
rtl/ingress/bw_ingress.v
