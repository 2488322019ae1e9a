`verilator_config

// The lane input carries four unused bits above each 12-bit code.
lint_off -rule UNUSEDSIGNAL -file "*/bw_ingress_lane.v" -match "*'tdata_reg'*"

// Rounding drops the low bits of the correlation and cancel sums.
lint_off -rule UNUSEDSIGNAL -file "*/bw_ingress_correlate.v" -match "*'corr_*_full'*"
lint_off -rule UNUSEDSIGNAL -file "*/bw_ingress_cancel.v" -match "*'cancel_*_full'*"

// The normalized half sums fit 16 bits by construction of the shift.
lint_off -rule UNUSEDSIGNAL -file "*/bw_ingress_estimate.v" -match "*'norm_z*'*"

// Power, variance and spread fit the 32-bit registers after the divide by N.
lint_off -rule UNUSEDSIGNAL -file "*/bw_ingress_health.v" -match "*'s5_power_mean_reg'*"
lint_off -rule UNUSEDSIGNAL -file "*/bw_ingress_health.v" -match "*'variance_full'*"

// The mean square never exceeds the power, so the spread needs only its low
// bits.
lint_off -rule UNUSEDSIGNAL -file "*/bw_ingress_health.v" -match "*'s4_mean_square_reg'*"

// The lane counter is wider than the lane select, and the CORDIC input is the
// low 24 bits of the normalized drift, which fits them by construction.
lint_off -rule UNUSEDSIGNAL -file "*/bw_ingress_tone.v" -match "*'lane_number'*"
lint_off -rule UNUSEDSIGNAL -file "*/bw_ingress_tone.v" -match "*'drift_*_scaled'*"

// The checker's expected cancel and correlation terms drop the rounded-off bits.
lint_off -rule UNUSEDSIGNAL -file "*/bw_ingress_checker.sv" -match "*'full'*"

// The lag products take the 12 upper bits of y, and the coarse CORDIC input
// is the low 24 bits of the normalized sum, which fits them by construction.
lint_off -rule UNUSEDSIGNAL -file "*/bw_ingress_lag.v" -match "*'y_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/bw_ingress_coarse.v" -match "*'lane_number'*"
lint_off -rule UNUSEDSIGNAL -file "*/bw_ingress_coarse.v" -match "*'sum_*_scaled'*"
