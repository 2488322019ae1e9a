+incdir+rtl/include
rtl/cov/bw_cov_mac_lane.v
rtl/cov/bw_cov_mac.v
rtl/cov/bw_cov_block.v
rtl/cov/bw_cov_record.v
rtl/cov/bw_cov_estimate.v
rtl/cov/bw_cov.v
