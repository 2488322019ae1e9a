`verilator_config

// The arithmetic forms full-width sums and keeps the bits of the result, and
// only the beamforming fields of a period entry are used.
lint_off -rule UNUSEDSIGNAL -file "*rtl/beam/bw_beam*.v" -match "Bits of signal are not used*"
