# Zadoff-Chu reference unit

ZC_SOURCES := rtl/common/bw_csa.v rtl/common/bw_frame_saturation.v -f rtl/zc.f
ZC_CHECKERS := rtl/zc/bw_zc_checker.sv rtl/zc/bw_zc_recip_checker.sv
ZC_SIM = $(SIM_RUN) +incdir+rtl/include $(ZC_SOURCES) $(ZC_CHECKERS) dv/unit/zc/tb_bw_zc.sv \
	--top tb_bw_zc

ZC_TESTS := test-zc-reduced test-zc-full

UNIT_TESTS += test-zc
.PHONY: test-zc $(ZC_TESTS)
test-zc: $(ZC_TESTS)

# Every N up to the build's largest, with the reciprocal checked for every length, at
# the shortest lead and at a longer one
test-zc-reduced:
	$(call run_test,zc_reduced,$(ZC_SIM) -G SLOTS=4 -G LOG2N_MAX=10 -G LEAD=26 --seed 1 $(call SIM_RANDOM_INIT,bw_zc,1) $(call SIM_RANDOM_INIT,bw_zc_recip,1))

test-zc-full:
	$(call run_test,zc_full,$(ZC_SIM) -G SLOTS=16 -G LOG2N_MAX=12 -G LEAD=29 --seed 2 $(call SIM_RANDOM_INIT,bw_zc,2) $(call SIM_RANDOM_INIT,bw_zc_recip,2))

COV_TESTS += zc_reduced
COV_SOURCES_zc_reduced := +incdir+rtl/include $(ZC_SOURCES) $(ZC_CHECKERS) dv/unit/zc/tb_bw_zc.sv \
	--top tb_bw_zc -G SLOTS=4 -G LOG2N_MAX=10 -G LEAD=26
COV_SEED_zc_reduced := 1
