+incdir+rtl/include
rtl/ingress/bw_ingress_sat.v
rtl/ingress/bw_ingress_sine_rom.v
rtl/ingress/bw_ingress_cordic.v
rtl/ingress/bw_ingress_dc.v
rtl/ingress/bw_ingress_stats.v
rtl/ingress/bw_ingress_correlate.v
rtl/ingress/bw_ingress_estimate.v
rtl/ingress/bw_ingress_lag.v
rtl/ingress/bw_ingress_cancel.v
rtl/ingress/bw_ingress_lane.v
rtl/ingress/bw_ingress_health.v
rtl/ingress/bw_ingress_coarse.v
rtl/ingress/bw_ingress_tone.v
rtl/ingress/bw_ingress.v
