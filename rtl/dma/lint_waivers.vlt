`verilator_config

// The window stream's completion flag is not needed, because a window that
// ends early is found from the bin index and the done event.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/bw_dma.v" -match "*'s_win_done_complete'*"

// Snapshot FIFOs are written only into reserved room, so their ready is read
// by the bound checker alone.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/bw_dma.v" -match "*'fifo_ready'*"

// Covariance records are admitted only with room for the whole record, so
// the stream never holds its source, which has no ready. The bound checker
// alone reads the stream's ready, to assert exactly that.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/bw_dma.v" -match "*'cov_ready'*"

// Ring bases are 32-byte aligned and sizes below 2^31, so those bits are
// ignored, and the ring offset sums keep a carry bit that is never set.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/bw_dma_plan.v" -match "*'cfg_base'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/bw_dma_plan.v" -match "*'cfg_size'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/bw_dma_plan.v" -match "*'ring_gap'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/bw_dma_ring.v" -match "*'admit_offset_reg'*"

// The period configuration carries every unit's fields, and the snapshot
// builder reads only its selection, the sweep and the window start.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/bw_dma_snap.v" -match "*'new_cfg'*"

// The checker compares whole buses and spare bits of its result vectors.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/bw_dma_checker.sv"
