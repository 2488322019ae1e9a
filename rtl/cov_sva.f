rtl/cov/bw_cov_checker.sv
