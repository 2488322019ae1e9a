+incdir+rtl/include
rtl/beam/bw_beam.v
