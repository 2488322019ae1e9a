rtl/null/bw_null_checker.sv
