# M25, tracking of a period in the tone canceller, && changed to ||

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/ingress/bw_ingress_tone.v gold/rtl/ingress/bw_ingress_cordic.v gold/rtl/ingress/bw_ingress_sine_rom.v gold/rtl/common/bw_sum.v
prep -top bw_ingress_tone
memory_map

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/ingress/bw_ingress_tone.v gate/rtl/ingress/bw_ingress_cordic.v gate/rtl/ingress/bw_ingress_sine_rom.v gate/rtl/common/bw_sum.v
prep -top bw_ingress_tone
memory_map

# The tracking registers differ while the canceller is off
[match bw_ingress_tone]
gold-nomatch tracked_reg
gold-nomatch tracked_end_reg

# Keep the canceller state with them, so that only a start turns it on
[partition bw_ingress_tone]
merge /^(tone_state|state_reg|estimate_write|period_tracked|running|commit|release_now|start_apply|amp_clear)$/

[strategy induction]
use sby
engine smtbmc
depth 10

[strategy pdr]
use sby
engine abc pdr
