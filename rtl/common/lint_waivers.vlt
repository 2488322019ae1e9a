`verilator_config

// The carry word drops the top bit of each majority to keep the sum modulo
// 2^WIDTH.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bw_csa.v" -match "*'majority'*"
