`verilator_config

// The bin number is implied by the position in the frame.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ifft/bw_ifft.v" -match "*'s_index'*"

// Only the window start of the period configuration is read here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ifft/bw_ifft.v" -match "*'entry_cfg'*"

// Only a stage with a twiddle multiply after it uses its look-ahead position,
// and the window rounding keeps the bits above the guard bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ifft/bw_ifft.v" -match "*'ahead_position'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ifft/bw_ifft.v" -match "Bits of signal are not used: 'sum'*"
