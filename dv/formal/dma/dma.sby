[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 15
cover: mode cover
cover: depth 15

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top bw_dma_formal -I. bw_dma_formal.sv bw_dma.v bw_dma_ring.v bw_dma_plan.v bw_dma_axi.v bw_dma_snap.v bw_dma_checker.sv bw_fifo.v bw_fifo_flop.v bw_fifo_ram.v bw_ram_sp.v bw_ram_macro.v
prep -top bw_dma_formal
flatten
memory_map
opt -full
opt_clean -purge
setundef -anyseq

[files]
bw_dma_formal.sv
../../../rtl/include/bw_defs.vh
../../../rtl/dma/bw_dma.v
../../../rtl/dma/bw_dma_ring.v
../../../rtl/dma/bw_dma_plan.v
../../../rtl/dma/bw_dma_axi.v
../../../rtl/dma/bw_dma_snap.v
../../../rtl/dma/bw_dma_checker.sv
../../../rtl/common/bw_fifo.v
../../../rtl/common/bw_fifo_flop.v
../../../rtl/common/bw_fifo_ram.v
../../../rtl/common/bw_ram_sp.v
../../../rtl/common/bw_ram_macro.v
