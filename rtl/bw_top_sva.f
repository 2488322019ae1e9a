-f rtl/common_sva.f
rtl/ingress/bw_ingress_checker.sv
rtl/excise/bw_excise_checker.sv
rtl/excise/bw_excise_budget_checker.sv
rtl/beam/bw_beam_checker.sv
rtl/zc/bw_zc_checker.sv
rtl/zc/bw_zc_recip_checker.sv
rtl/framer/bw_framer_checker.sv
rtl/framer/bw_framer_sets_checker.sv
rtl/csr/bw_csr_axil_checker.sv
rtl/csr/bw_csr_commit_checker.sv
rtl/detect/bw_detect_checker.sv
rtl/pdap/bw_pdap_bank_checker.sv
rtl/pdap/bw_pdap_checker.sv
-f rtl/coherent_sva.f
-f rtl/cov_sva.f
rtl/fft/bw_fft_checker.sv
rtl/ifft/bw_ifft_checker.sv
rtl/dma/bw_dma_checker.sv
-f rtl/null_sva.f
rtl/bw_top_checker.sv
