+incdir+rtl/include
rtl/zc/bw_zc_sincos.v
rtl/zc/bw_zc_mod.v
rtl/zc/bw_zc_phase.v
rtl/zc/bw_zc_delay.v
rtl/zc/bw_zc_recip.v
rtl/zc/bw_zc.v
