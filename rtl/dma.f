+incdir+rtl/include
rtl/dma/bw_dma.v
