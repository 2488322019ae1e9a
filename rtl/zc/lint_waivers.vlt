`verilator_config

// The arithmetic forms full-width sums and products and keeps the bits of the
// result, and a reduction's unused quotient or remainder is left to synthesis.
lint_off -rule UNUSEDSIGNAL -file "*rtl/zc/bw_zc*.v" -match "Bits of signal are not used*"
