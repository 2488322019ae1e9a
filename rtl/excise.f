+incdir+rtl/include
rtl/excise/bw_excise_budget.v
rtl/excise/bw_excise.v
