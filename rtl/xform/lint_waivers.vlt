`verilator_config

// Rounding adds the half below the kept bits and keeps the bits above it, and
// the inverse datapath drops top bits that the modulus bound leaves unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/xform/bw_xform_*.v" -match "Bits of signal are not used*"

// The inverse transform never saturates, so its quantizer takes no scale bit
// and its butterfly leaves the clip outputs open.
lint_off -rule UNUSEDSIGNAL -file "*rtl/xform/bw_xform_quantize.v" -match "*'scale'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/xform/bw_xform_butterfly.v" -match "*'clipped'*"

// A delay of zero clocks is a wire.
lint_off -rule UNUSEDSIGNAL -file "*rtl/xform/bw_xform_delay.v" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/xform/bw_xform_delay.v" -match "*'rst'*"
