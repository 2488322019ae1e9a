+incdir+rtl/include
rtl/detect/bw_detect_beam.v
rtl/detect/bw_detect.v
