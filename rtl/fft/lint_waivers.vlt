`verilator_config

// The sample number is regenerated from the stage counters.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fft/bw_fft.v" -match "*'s_index'*"

// Only the scaling field of the period configuration is read here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fft/bw_fft.v" -match "*'entry_cfg'*"

// Only a stage with a twiddle multiply after it uses its look-ahead position.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fft/bw_fft.v" -match "*'ahead_position'*"
