[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang --top bw_pdap_formal bw_pdap_formal.sv bw_pdap_bank.v bw_pdap_bank_checker.sv bw_ram_sp.v bw_ram_macro.v
prep -top bw_pdap_formal
memory_map
opt -fast
setundef -anyseq

[files]
bw_pdap_formal.sv
../../../rtl/pdap/bw_pdap_bank.v
../../../rtl/pdap/bw_pdap_bank_checker.sv
../../../rtl/common/bw_ram_sp.v
../../../rtl/common/bw_ram_macro.v
