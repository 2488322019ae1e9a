[tasks]
prove

[options]
prove: mode prove
prove: depth 12

[engines]
prove: smtbmc yices

[script]
read_slang -DFORMAL --top bw_null_formal -I. bw_null_formal.sv bw_null_control.v bw_null_write.v bw_fifo_flop.v
hierarchy -top bw_null_formal
proc
flatten
memory_map
opt -full
setundef -anyseq

[files]
bw_null_formal.sv
../../../rtl/null/bw_null_control.v
../../../rtl/null/bw_null_write.v
../../../rtl/null/bw_null_defs.vh
../../../rtl/common/bw_fifo_flop.v
