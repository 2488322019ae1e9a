+incdir+rtl/include
-f rtl/common.f
-f rtl/csr.f
-f rtl/framer.f
-f rtl/ingress.f
-f rtl/xform/xform.f
-f rtl/fft.f
-f rtl/excise.f
-f rtl/beam.f
-f rtl/zc.f
-f rtl/ifft.f
-f rtl/detect.f
-f rtl/pdap.f
-f rtl/coherent.f
-f rtl/cov.f
-f rtl/null.f
-f rtl/dma.f
rtl/bw_top.v
