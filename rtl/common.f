+incdir+rtl/include
rtl/common/bw_reset_sync.v
rtl/common/bw_square.v
rtl/common/bw_csa.v
rtl/common/bw_sum.v
rtl/common/bw_frame_saturation.v
rtl/common/bw_ram_macro.v
rtl/common/bw_ram_sp.v
rtl/common/bw_fifo_flop.v
rtl/common/bw_fifo_ram.v
rtl/common/bw_fifo.v
