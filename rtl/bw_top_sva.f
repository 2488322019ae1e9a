-f rtl/common_sva.f
rtl/ingress/bw_ingress_checker.sv
rtl/excise/bw_excise_checker.sv
rtl/excise/bw_excise_budget_checker.sv
