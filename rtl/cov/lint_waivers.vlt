`verilator_config

// Only the covariance fields of a period entry are used, the subband is the
// low three bits of a shifted bin number, and the constant tables keep the
// low bits of integer places.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cov/bw_cov*.v" -match "Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cov/bw_cov*.v" -match "Bits of function variable are not used*"
