+incdir+rtl/include
rtl/dma/bw_dma_ring.v
rtl/dma/bw_dma_plan.v
rtl/dma/bw_dma_axi.v
rtl/dma/bw_dma_snap.v
rtl/dma/bw_dma_stream.v
rtl/dma/bw_dma_open.v
rtl/dma/bw_dma.v
