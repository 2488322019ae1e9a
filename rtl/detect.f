+incdir+rtl/include
rtl/detect/bw_detect.v
