`verilator_config

// The port list is common to every unit, and the position counter is sized
// for the largest transform whatever the build.
lint_off -rule UNUSEDPARAM -file "*/bw_excise.v" -match "*'LOG2N_MAX'*"

// The means fit the power width by construction of the shifts.
lint_off -rule UNUSEDSIGNAL -file "*/bw_excise.v" -match "*'mean_*'*"

// Only the excision fields of the period configuration are read here.
lint_off -rule UNUSEDSIGNAL -file "*/bw_excise.v" -match "*'settings_cfg'*"

// The products of the reduced build keep a top bit that is always zero.
lint_off -rule UNUSEDSIGNAL -file "*/bw_excise.v" -match "*'product_*'*"
// The checker compares the output with the input 23 clocks earlier.
lint_off -rule TICKCOUNT -file "*/bw_excise_checker.sv"
// The power drops the low bits of the lane total, and the reduced build
// leaves its top bits zero.
lint_off -rule UNUSEDSIGNAL -file "*/bw_excise.v" -match "*'total_power'*"
