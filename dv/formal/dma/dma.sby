[tasks]
prove
progress
pointers
bmc
bmc_accounting
accounting_pdr
cover
cover_whole

[options]
prove: mode prove
prove: depth 3
progress: mode prove
progress: depth 3
pointers: mode prove
pointers: depth 2
bmc: mode bmc
bmc: depth 15
bmc_accounting: mode bmc
bmc_accounting: depth 13
accounting_pdr: mode prove
cover: mode cover
cover: depth 18
cover_whole: mode cover
cover_whole: depth 40

[engines]
prove: smtbmc bitwuzla
progress: smtbmc bitwuzla
pointers: smtbmc bitwuzla
bmc: smtbmc bitwuzla
bmc_accounting: smtbmc bitwuzla
accounting_pdr: abc pdr
cover: smtbmc yices
cover_whole: smtbmc yices

[script]
~cover_whole: read_slang -DFORMAL --top bw_dma_formal -I. bw_dma_formal.sv bw_dma.v bw_dma_ring.v bw_dma_plan.v bw_dma_axi.v bw_dma_snap.v bw_dma_stream.v bw_dma_open.v bw_dma_checker.sv bw_fifo.v bw_fifo_flop.v bw_fifo_ram.v bw_ram_sp.v bw_ram_macro.v
cover_whole: read_slang -DFORMAL -DCOVER_WHOLE_SNAPSHOT --top bw_dma_formal -I. bw_dma_formal.sv bw_dma.v bw_dma_ring.v bw_dma_plan.v bw_dma_axi.v bw_dma_snap.v bw_dma_stream.v bw_dma_open.v bw_dma_checker.sv bw_fifo.v bw_fifo_flop.v bw_fifo_ram.v bw_ram_sp.v bw_ram_macro.v
prep -top bw_dma_formal
flatten
memory_map
opt -full
opt_clean -purge
setundef -anyseq
select -set pointers */n:*_open_matches_pointers */n:*_open_counted */n:*_read_behind_write */n:*cov_admit_by_room
select -set accounting */n:*snapshot_writes_accounted */n:*issue_accounted */n:*issue_within_admitted */n:*fifo_write_has_room */n:*sources_consistent
select -set bounded @pointers @accounting
select -set progress */n:*_progress */n:*progress_ranked
prove: chformal -assert -remove @bounded @progress
progress: chformal -assert -remove @pointers
progress: chformal -assert2assume */t:$check @progress %d
pointers: chformal -assert -remove @progress
pointers: chformal -assert2assume */t:$check @pointers %d
bmc: chformal -assert -remove */t:$check @pointers %d
bmc_accounting: chformal -assert -remove */t:$check @accounting %d
accounting_pdr: select -set snapshot */n:*snapshot_writes_accounted */n:*fifo_write_has_room
accounting_pdr: chformal -assert -remove */t:$check @snapshot %d
accounting_pdr: techmap
accounting_pdr: opt -fast
accounting_pdr: setundef -anyseq
cover: chformal -cover -remove */n:*snap_whole_record_written
cover_whole: select -set whole */n:*snap_whole_record_written
cover_whole: chformal -cover -remove */t:$check @whole %d

[files]
bw_dma_formal.sv
../../../rtl/include/bw_defs.vh
../../../rtl/dma/bw_dma.v
../../../rtl/dma/bw_dma_ring.v
../../../rtl/dma/bw_dma_plan.v
../../../rtl/dma/bw_dma_axi.v
../../../rtl/dma/bw_dma_snap.v
../../../rtl/dma/bw_dma_stream.v
../../../rtl/dma/bw_dma_open.v
../../../rtl/dma/bw_dma_checker.sv
../../../rtl/common/bw_fifo.v
../../../rtl/common/bw_fifo_flop.v
../../../rtl/common/bw_fifo_ram.v
../../../rtl/common/bw_ram_sp.v
../../../rtl/common/bw_ram_macro.v
