# M05, read of a PDAP bank word for an empty direction, the empty term dropped

[gold]
read_slang --top bw_pdap_bank_harness gold/rtl/common/bw_ram_macro.v gold/rtl/common/bw_ram_sp.v gold/rtl/pdap/bw_pdap_bank.v gold/dv/mutants/equivalence/bw_pdap_bank_harness.sv
prep -flatten -top bw_pdap_bank_harness
memory_map

[gate]
read_slang --top bw_pdap_bank_harness gate/rtl/common/bw_ram_macro.v gate/rtl/common/bw_ram_sp.v gate/rtl/pdap/bw_pdap_bank.v gate/dv/mutants/equivalence/bw_pdap_bank_harness.sv
prep -flatten -top bw_pdap_bank_harness
memory_map

# The bank's RAM port and write buffer differ for a clock, so nothing inside
# the bank is a match point, nor is anything that the harness derives from it
[match bw_pdap_bank_harness]
gold-nomatch u_bank.*
gold-nomatch quiet
gold-nomatch drain_en
gold-nomatch drain_rdata
gold-nomatch s_valid
gold-nomatch s_sop
gold-nomatch s_index
gold-nomatch next_index
gold-nomatch last_valid
gold-nomatch window_open
gold-nomatch clear_all
gold-nomatch kept
gold-nomatch holds

# Keep busy with the harness that reads it
[partition bw_pdap_bank_harness]
sticky busy

[strategy pdr]
use sby
engine abc pdr
