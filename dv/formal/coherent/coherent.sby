[tasks]
control
ram
sum

[options]
control: mode prove
control: depth 44
ram: mode prove
ram: depth 3
sum: mode bmc
sum: depth 32

[engines]
control: smtbmc bitwuzla
ram: smtbmc bitwuzla
sum: smtbmc yices

[script]
read_slang -DFORMAL --top bw_coherent_formal -I. bw_coherent_formal.sv bw_csa.v bw_coherent_product.v bw_coherent_reference.v bw_coherent_detector.v bw_sum.v bw_coherent_slot.v bw_coherent_slot_proof_checker.sv bw_ram_sp.v bw_ram_macro.v
hierarchy -top bw_coherent_formal
proc
setundef -undriven -anyseq
prep -top bw_coherent_formal
sum: cutpoint -noscopeinfo bw_ram_sp
flatten
memory_map
opt -full
select -set data */n:*write_is_sum */n:*bank_bin_delayed */n:*read_returns_written */n:*ram_holds_written
select -set ram */n:*read_returns_written */n:*ram_holds_written
select -set sum */n:*write_is_sum */n:*bank_bin_delayed
control: chformal -assert -remove @data
ram: chformal -assert -remove */t:$check @ram %d
sum: chformal -assert -remove */t:$check @sum %d
opt_clean -purge
setundef -anyseq

[files]
bw_coherent_formal.sv
../../../rtl/include/bw_defs.vh
../../../rtl/common/bw_csa.v
../../../rtl/coherent/bw_coherent_product.v
../../../rtl/coherent/bw_coherent_reference.v
../../../rtl/coherent/bw_coherent_detector.v
../../../rtl/common/bw_sum.v
../../../rtl/coherent/bw_coherent_slot.v
../../../rtl/coherent/bw_coherent_slot_proof_checker.sv
../../../rtl/common/bw_ram_sp.v
../../../rtl/common/bw_ram_macro.v
