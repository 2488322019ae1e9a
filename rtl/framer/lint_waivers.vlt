`verilator_config

// The done events are checked by the bound checker only. Entries free on the
// three releases, so the framer logic has no use for them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/framer/bw_framer.v" -match "*'win_done_*"

// The sweep field of cfg_period is replaced by the step that the framer
// resolves from cfg_sched, so bw_csr drives it as zero and it is not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/framer/bw_framer.v" -match "*'cfg_period'*"
