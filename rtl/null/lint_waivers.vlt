`verilator_config

// The weights do not change when an estimate is scaled, so the solver
// normalizes each matrix itself and never reads the record exponents.
lint_off -rule UNUSEDSIGNAL -file "*rtl/null/bw_null.v" -match "*'round_exponent'*"

// The Newton operands and the pivot exponent fit in fewer bits than the sums
// they are taken from, and delta keeps the 24 low bits of its rounded shift,
// because a shift of 4 or more leaves only copies of the sign above them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/null/bw_null_engine.v" -match "*'shifted'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/null/bw_null_pivot.v" -match "*'rounded'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/null/bw_null_pivot.v" -match "*'k_wide'*"

// Each upper half of the split adder carries one extra low bit, which only
// sets its carry in and is dropped from the sum.
lint_off -rule UNUSEDSIGNAL -file "*rtl/null/bw_null_mac.v" -match "*'high_plain'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/null/bw_null_mac.v" -match "*'high_carried'*"
