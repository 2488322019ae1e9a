`verilator_config

// The specification ignores the AXI4-Lite protection bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/bw_csr.v" -match "*'s_axil_awprot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/bw_csr.v" -match "*'s_axil_arprot'*"
