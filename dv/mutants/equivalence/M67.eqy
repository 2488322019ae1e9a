# M67, start value of the row function of the covariance products, 0 changed to 1

# The lanes are read as black boxes, because the mutant does not touch them
# and their multipliers slow every engine down. The module is taken at the
# reduced build (4 lanes, N up to 1,024), which proves in about a minute.
[gold]
read_verilog -sv -lib -Igold/rtl/include gold/rtl/cov/bw_cov_mac_lane.v
read_verilog -sv -Igold/rtl/include gold/rtl/cov/bw_cov_mac.v
chparam -set LANES 4 -set LOG2N_MAX 10 bw_cov_mac
prep -flatten -top bw_cov_mac
memory_map

[gate]
read_verilog -sv -lib -Igate/rtl/include gate/rtl/cov/bw_cov_mac_lane.v
read_verilog -sv -Igate/rtl/include gate/rtl/cov/bw_cov_mac.v
chparam -set LANES 4 -set LOG2N_MAX 10 bw_cov_mac
prep -flatten -top bw_cov_mac
memory_map

# Merge every matched signal but the lane cells into one partition, so that
# signal correspondence pairs all registers at once. The partition step
# crashes when a black box cell is merged.
[partition bw_cov_mac]
merge /(?!.*u_lane).*/

[strategy pdr]
use sby
engine abc scorr; pdr
